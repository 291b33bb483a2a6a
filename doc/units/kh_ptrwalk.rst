kh_ptrwalk
==========

kh_ptrwalk turns the data pointer of a command into host segments. It has
``Cfg.walkers`` (4) walkers. A walk job from kh_cmdctx takes the lowest idle
walker, and the walker produces the command's segments in host-stream order,
split at 4 KiB host pages, at the ends of PRP entries and SGL descriptors, and
at chunk ends. Segments toward the buffer (Write, Dataset Management, firmware
data from the host) leave on ``seg_rd_o`` for kh_dmard, and segments toward
the host (Read, firmware data to the host) on ``seg_wr_o`` for kh_dmawr. Every
walk ends with an end mark on the same channel, and the walker stays with the
command until kh_dmard or kh_dmawr returns it on ``rel_rd_i`` or ``rel_wr_i``.

==================== ========================================================
Module               Job
==================== ========================================================
kh_ptrwalk           job dispatch, output channels, bind, event and AR
                     arbitration, R input register
kh_ptrwalk_rows      list beat rows of every walker, arrival decode, entry
                     reads toward the walkers' queues
kh_ptrwalk_walker    one walker: job, head queue, chunk gate, segment
                     generator
kh_ptrwalk_list      list fetch of one walker: seed entries, group sizing,
                     AR offer, row records, the read pointer and the byte
                     count in list order
kh_ptrwalk_queue     entry queues of all walkers in one register file, and
                     the refill of their head queues
kh_ptrwalk_defs_pkg  entry types, descriptor decode and queue sizes
kh_ptrwalk_prp_lane  place of one PRP list entry in an R beat
==================== ========================================================

Segments
--------

Every segment is as long as the rules allow, so the segmentation is fixed by
the pointers and the format:

* a segment ends at the end of its PRP entry or SGL descriptor, at the end of
  a 4 KiB host page, at the end of a chunk and at the end of the command;
* a chunk holds 4096 host bytes, 4104 with 4 KiB blocks and 8 bytes of PI in
  the host stream, or 4160 with eight 512-byte blocks and their PI. PI is in
  the host stream when ``fmt.ms8`` is set and PRACT does not strip it (PRACT
  set with a PI type other than 0). In the lean build every chunk is 4096
  bytes;
* the first segment of a chunk carries ``chunk_start`` and the chunk header,
  the last one ``chunk_end``, and the last segment of the command ``last``;
* a bit bucket segment has ``bit_bucket`` set and a zero address, and is split
  at 4096 bytes and at chunk ends only.

The header carries the tag, walker, chunk index, ``last_chunk``, the buffer
and host bytes of the chunk, the format, PRACT, PRCHK, the application tag
and mask, and the reference tag of the chunk's first block (the job's
reference tag plus the blocks before the chunk, for PI types 1 and 2). For a
partial chunk with PI the data bytes are the host bytes less 8 per whole
block, found with constant comparators. The slot is the one kh_media handed
over for a Read, the job's slot for a firmware transfer, and 0 for a Write.

Each channel is held by one walker from a ``chunk_start`` segment until that
walker's ``chunk_end`` segment or end mark. kh_dmawr serves one chunk at a
time, and kh_dmard starts draining a chunk on its first burst, so neither may
be offered another walker's segment while it waits inside a chunk. Toward the
host, the end mark of a walker that has sent a segment of its command may pass
a held channel, because kh_dmawr drops end marks of walkers it is not serving.
Toward the buffer nothing passes, because kh_dmard queues an end mark behind
its command's segments. Outside a chunk the channels are arbitrated
round-robin per segment. A walker offers its segment straight from its walk
state, and the output register of each channel is the one register on the way.
A walker that stops withdraws a segment that was offered but not taken.

A walker never holds a channel while it waits for host memory. It opens a
chunk only when the bytes of the entries it holds cover the chunk, so every
entry the chunk needs has arrived before its first segment is sent. The
entries held are the rest of the current one and every entry that has arrived
in list order, in the rows, in the decode stages, in the walker's queue or in
its head queue. An SGL walker that waits at an uncovered gate reads ahead
until its entries cover the chunk. Releasing a channel inside a chunk is not
an option, because kh_dmard and kh_dmawr take segments in order on one channel
and each serves one chunk at a time, so a segment of another walker could
block the channel in front of the rest of the chunk.

The gate also opens when no list read is in flight and none can be issued,
because every entry the command needs has been read or because all 66 places
of the walker are taken. In the first case the entries held are all there is,
and a short SGL is reported inside the chunk without a list read. The second
case arises only for a chunk that needs more than 66 entries besides the
current one, which cannot happen with data blocks of 64 bytes or more (a 4160
or 4104-byte chunk then needs at most 66). Such a chunk opens short of
entries, and the walker then holds its channel while it waits for each further
list read.

Reads
-----

For a Read (``to_host`` = 1 without ``fw_slot``) the walker sends
``walker_bind_o`` to kh_media once, and then waits for each chunk's
``rd_chunk_i`` before it emits that chunk's first segment. Up to two ready
chunks are held per walker, and they must arrive in chunk order. The
walker shows on ``rd_chunk_room_o`` that it has a free place (the hold queue
is not full), and kh_media delivers a chunk to it only then. A firmware
transfer names its slot in the job and does not wait.

PRP
---

PRP1 may carry any dword-aligned offset and covers the rest of its page. When
the transfer does not fit, PRP2 is the second page if one more page is
needed, and a list pointer otherwise. The list starts at the pointer's offset
and runs to the end of that page. When more entries are needed than the page
holds, its last entry points to the next list page. The setup takes three
cycles: the bytes after PRP1, then the page count, then the first entries.

The walker reports PRP Offset Invalid (SCT 0h, SC 13h) when PRP1 is not dword
aligned, when a list pointer is not qword aligned, and when any later entry,
a chained list pointer included, has a nonzero offset. The check is made when
the walk reaches the entry, so every segment before it is emitted first.

SGL
---

SGL logic is only built when ``Cfg.sgl_en`` is set. The descriptor in the
command may be a data block, a bit bucket (toward the host only), or a
segment or last segment descriptor. A segment's last descriptor must be a
segment or last segment descriptor, and a last segment holds only data and
bit bucket descriptors. Segments must be 16-byte aligned with a length that
is a nonzero multiple of 16. An SGL that describes more than the transfer is
accepted, and the extra descriptors are not used.

=================================== ========================================
Case                                Status (SCT 0h)
=================================== ========================================
type above 3, a subtype other than  SGL Descriptor Type Invalid (11h)
0, a bit bucket on a transfer to
the buffer
segment descriptor anywhere but     Invalid SGL Segment Descriptor (0Dh)
the end of a segment, a segment
that does not end in one, a bad
segment length or alignment
descriptors end before the          Data SGL Length Invalid (0Fh)
transfer length
=================================== ========================================

List fetch
----------

PRP entries are read in groups of at most 8 (64 bytes) and SGL descriptors in
groups of at most 8 (128 bytes). A group ends at the next 64-byte or 128-byte
boundary, at the end of the list page or segment, and at the last entry the
command needs, so nothing past the transfer is read. A walker reads the next
group while it holds 4 entries or fewer (entries queued or reserved for a
read in flight), so about 512 cycles of data at full rate are in hand when a
read starts. An SGL walker also reads the next group while the entries that
have arrived do not cover the chunk that it is sending or waiting to open.
Such a read can bring descriptors past the chunk's last one, up to two
groups, but never past the entries the command needs. No list is read further
ahead. The first group of a new list page or segment
follows the arrival of the entry that points to it.

A walker reserves at most 66 places, the 64 of its queue and the 2 of its
head queue, and a group is also cut at the places left. It has at most two
reads in flight. ARID [2:0] is the walker and a group bit. Space for a group
is reserved before its AR is issued, so R is never held back (``r_ready`` is
always 1). The two reads may return in either order. The bytes of a read
that returns before the older one are counted for the gate only when the
older one is complete, and its group slot is not reused until then.

Each R beat is written as it came into a row of one register file
(``kh_rf_1r1w``, 32 rows of 256 bits, 8 rows per walker), at the row that the
group reserved for that beat, in whatever order the beats of different reads
arrive. A row record in flops marks the lanes of the row that belong to the
group and the arrival of its beat. A group takes at most 2 rows (PRP) or 4
(SGL), and it is issued only when its rows are free. At arrival the beat is
also decoded once for the data bytes of its entries (the chunk gate counts
them) and for a link entry, whose address starts the next group.

Entries leave the rows in list order, one per cycle over all walkers, granted
round-robin, while the walker's queue has room for them, counting those on
the way. The row is read in the grant cycle, the entry's lane is picked into a
register in the next, and it is decoded in the cycle after and written into
the walker's queue. The queues of all walkers are one register file
(``kh_rf_1r1w``, 256 entries of 107 bits, four ``fakeregfile_128x64``
macros), with a write pointer, a read pointer and a count per walker. A good
link entry is not queued and gives its place back when it is decoded. A link
that fails a check is queued as a bad entry, so the walker reports it when it
reaches it. A second round-robin read per cycle moves each walker's entries
from its queue into its head queue of 2 entries, counting the read in flight,
and only entries written in an earlier cycle are read, because the register
file returns the old word on a read of a word written in the same cycle. An
assertion keeps a model of each queue in entry order and checks every entry
read against it. An entry reaches the walker 5 cycles after its row grant
when its queue is empty. The entries of
the command itself (PRP1, PRP2 when it is a page, the SGL descriptor of the
command) go straight into the head queue in the two cycles before the walk
starts.

Every R beat is registered at the unit's input before it is routed by ARID and
decoded, so the decode starts from a flop. This adds one cycle to each list
read. A list unit offers its group straight from its fetch pointer, and the
AR stage of kh_ptrwalk, which takes a group only when it is empty, is the one
register before the host read multiplexer. With that stage, the AR register of
the multiplexer, its R register and this one, a refill takes 484 cycles at 480
cycles of host latency, and the first entry of the
group reaches the walker 6 cycles after its beat, against the 512 cycles of
data that 4 entries hold at full rate. A clear empties the register, the read
stages, the queues, the head queues and the row records, and a job start
empties its walker's queue. The register files have no reset. A row is read
only after its record marks a beat written since, and a queue entry only
after it was written for the current job.

Errors, cancel and drain
------------------------

On an error the walker raises ``evt_o`` (EvError with the status, DNR set
except for Data Transfer Error) and stops. An R SLVERR on a list read gives
Data Transfer Error (SCT 0h, SC 04h) at once. The done event of the host
phase follows the end mark through kh_dmard or kh_dmawr, and lets the command
complete. The walker therefore sends its end mark only after the event has
been taken on ``evt_o``, because kh_cmdctx must see a command's error before
its last done event, and only after every list read of the walker has its
last R beat, because the host may reuse the command's PRP lists and SGL
segments once it sees the completion. The end mark reaches ``seg_rd_o`` or
``seg_wr_o`` two cycles after the event handshake at the earliest. An
assertion at the end of kh_ptrwalk checks that no end mark is offered while
its command's event waits, and one at the end of the walker that none is
offered while a list read is out. A set ``cancel_i`` bit of the walker's tag, or
``pm_ctl_i.drain``, stops the walker the same way without an event, and the
end mark waits for the list reads in the same way. The drain is
registered where it enters the unit, so the walkers stop one cycle after it
rises, while ``walk_job_ready_o`` falls with it in the same cycle.

While the end mark waits, a walker that stopped inside a chunk toward the
buffer keeps ``seg_rd_o`` locked, and kh_dmard waits inside that chunk. The
wait lasts until kh_cmdctx takes the event and the list reads end. Neither
depends on kh_dmard or kh_ptrwalk, because list read data is never held back.
kh_cmdctx sets the tag's cancel bit when it takes the event, so
kh_dmard may drop the stream on the cancel before the end mark arrives, as it
does for any cancel. A clear during the wait drops the event, the end mark
and the walker's state together. Segments already handed on are not withdrawn. List beats that arrive after
the stop, including the later beats of a read whose first beat was SLVERR, are
received and thrown away. Entries already granted from the rows still reach the head
queue, which the next job clears, and the walker waits for them as well.

A Read that stops may hold ready chunks whose slots kh_media has handed over.
The walker keeps accepting its own chunks for 4 cycles after it sees the
cancel or the drain, and a Read that stopped on its own error first waits for
the cancel, because kh_media stops handing over chunks only once it sees it.
kh_media loads no chunk for delivery in a drain, so the chunk it offers then
was loaded before the drain and is taken in those cycles. Each held
chunk, and a chunk already taken for which no segment was sent, then goes out
as a drop segment: ``chunk_start`` and ``chunk_end`` set,
``len`` 0 and ``hdr.drop`` = 1 with the slot, so that kh_dmawr frees the slot
through kh_buf. The end mark follows the drop segments.

``walk_job_ready_o`` is low during a drain and in a clear. ``busy_o`` is high
while a walker is not idle, an output is valid, a list read is in flight or an
R beat is in the input register.

Limits
------

* SGL segments must be 16-byte aligned. A segment descriptor that points to
  an address with a nonzero offset in its low 4 bits is reported as Invalid
  SGL Segment Descriptor.
* A chunk that needs more than 66 SGL entries besides the current one (data
  blocks shorter than 64 bytes on average) opens when the walker's 66 places
  are full, before all of its descriptors are read. The walker then holds its
  channel while it waits for each further list read, and the other walkers
  wait with it.
* The drop segment (``len`` 0) must be understood by kh_dmawr.
* The four walkers share one row read and one queue read per cycle, and a link
  entry takes a row read as well. A walker uses an entry at most every 3
  cycles, so with four walkers on SGL descriptors of one per segment a walker
  can wait several cycles inside a chunk for its next entry, although it has
  arrived.
* ``rd_chunk_ready_o`` depends on the offered chunk's walker and tag, and
  ``walk_job_ready_o`` on ``pm_ctl_i.drain`` and ``clr_i``, so neither comes
  from the unit's own flops alone.

Tests
-----

``dv/unit/ptrwalk/tb_kh_ptrwalk.sv`` (tests ``ptrwalk`` and
``ptrwalk_seed2``, both builds) builds PRP lists and SGL segments in a host
memory model and computes the expected segments and headers in the testbench.
It checks every segment field and header, the ready-chunk order and slot use,
that every slot handed over is used or dropped, that list reads stay inside
the entries the command needs and inside their 64-byte or 128-byte group, that
no more than two reads per walker are in flight and no more than 8 entries are
read ahead of the walk, that each error has its status and is taken before its
command's end mark, and that a cancelled walker emits at most two data
segments after the cancel. Directed phases run four walkers at once on short
descriptors and long PRP lists with list data returned within 1 to 6 cycles
(and check that a walker's rows were written and read in the same cycle), SGL
Reads whose segments hold one data descriptor and a segment descriptor at odd
16-byte offsets behind a ready chunk held back 3,000 cycles, and a drain and
clear while walkers are inside their lists. The event channel is also held off for 10 to 100
cycles at a time, and two phases stop every walker on a PRP error with the
event channel held: one then lets the events go, and the other raises a drain
and then a clear while the end marks still wait. It covers PRP1 only,
PRP1 and PRP2, lists, chained lists with a nonzero first offset, all three
chunk sizes, every PRP offset error, SGL data blocks, bit buckets, segments
and every SGL error (default build only), cancels, list SLVERR, random
latency with reads returned in any order, backpressure on every output, and a
reset in mid-traffic followed by a job in the first cycle after reset. It
also checks that nothing of another walker enters a chunk toward the buffer,
and that only end marks of walkers that have sent a segment enter a chunk
toward the host.

In the default build, further phases run with list data after 480 cycles. One
SGL walk of one 64-byte block per segment runs beside three walkers of 16 KiB
PRP walks, in each direction, and the test fails when the mean PRP latency
grows by 480 cycles or more against the same PRP walks alone. Chunks at the
limit (64-byte blocks in one segment from 10h into a 128-byte block, the same
with 4160-byte chunks, and 4104-byte chunks of 66 entries on every walker)
must all open covered, and chunks of 1-byte blocks must open short. Every PRP
and SGL error is run on Reads whose walker waits 3,000 cycles at its gate. In
every phase a walker that waits inside a chunk that opened covered, for an
entry that is in none of its rows, decode stages or queue, fails the test.

``top_sgl_walk_latency`` (default build) runs 4 KiB PRP Reads on three queues
alone and then beside 16 KiB SGL Reads of one 1 KiB data block per segment,
and fails when the mean PRP completion latency grows by one host read latency
(480 cycles) or more. ``top_sgl_walk_latency_64`` does the same beside 8 KiB
SGL Reads of one 64-byte data block per segment.
