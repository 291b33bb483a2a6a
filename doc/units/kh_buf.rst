kh_buf
======

kh_buf holds the 512 KiB data buffer between the host side and the flash back
end. The buffer is 32 single-port banks of 512 rows of 256 bits, and every
transfer moves whole 32-byte beats. The bank count, the rows and the slot
count follow ``kh_cfg_t``, and the layout size uses 8 banks of 256 rows for
16 slots (one ``fakeram7_256x256`` per bank). Four ports share the banks: port 0 takes
the host write stream from kh_pi, port 1 streams chunks back to kh_pi for
kh_dmawr, and ports 2 and 3 serve writes and reads of the back-end AXI4
slave. The unit also owns the 8 KiB metadata RAM, the slot allocator with its
owner table, and firmware window 3.

The unit is split into these modules:

================  ===========================================================
Module            Job
================  ===========================================================
kh_buf            top, slot operations from kh_media, events
kh_buf_xbar       request queues, bank arbitration, banks, return path
kh_buf_retq       return queue of one read port
kh_buf_alloc      slot states, classes, caps and owner table
kh_buf_wport      port 0, the host write stream and filled slots
kh_buf_rport      port 1, chunk reads and the host read stream
kh_buf_axi        back-end AXI4 slave on ports 2 and 3, firmware beats
kh_buf_regs       firmware window, staging register and counters
================  ===========================================================

Banks and ports
---------------

A slot is 4 KiB, 128 beats. With ``B`` banks, beat ``b`` of slot ``s`` is
placed in bank ``b mod B`` at row ``s * 128 / B + b / B``, so a stream visits
the banks in turn. At the full size that is bank ``b[4:0]``, row
``{s, b[6:5]}``. The metadata RAM is one more target with two rows per slot:
row ``{s, h}`` holds bytes ``32h`` to ``32h + 31`` of the 64 bytes of PI of
slot ``s``. The ports hand the crossbar a slot, a beat and a metadata flag,
and only the crossbar turns them into a target and a row.

``B`` must be a power of two from 4 to 128, and ``B`` times
``Cfg.bank_rows`` must hold ``Cfg.slots`` slots of 128 beats. kh_buf_xbar
checks both at elaboration.

Each port has a request queue of ``Cfg.port_queue`` (4) entries. The queue
holds the slot, beat and flags of each request in flops. The 256-bit data of
a write request goes into a ``kh_rf_1r1w`` of 32 words beside the queue,
written when the request enters and read when it wins its bank. Every cycle
each bank looks at the head request of every queue and grants one of them
round robin. A head that loses stays at the head and asks again in the next
cycle, so two streams that meet fall out of step after one cycle and then run
at full rate. A bank is selected only in a cycle in which it is granted.

The crossbar has three stages:

=======  ==================================================================
Stage    Work
=======  ==================================================================
request  queue heads (registered), arbitration per bank, pop of the winners
bank     each port that won a bank registers its row once, and a write
         port's data leaves its register file; each bank registers only
         the index of the port it granted, which steers that port's row
         and data to the RAM, and the RAM is selected
return   the RAM output of each read port's bank is selected and written
         into the port's return queue
=======  ==================================================================

A port wins at most one bank per cycle, so one row register per port and one
register file read per write port are enough.

Read data therefore reaches the return queue exactly two cycles after its
grant. Each read port has a return queue of 32 places, and a read request
enters its request queue only while the port holds a free place, so a
return never finds the queue full and the banks never stall on a slow
consumer. The return queue keeps its entries in a ``kh_rf_1r1w`` of 32
words, reads them one cycle ahead into a 2-entry output FIFO, and passes a
return straight to that FIFO while nothing waits in the file, so an
unstalled port sees its data one cycle after it enters the queue.

A request may also be a null request, which is granted at once without a
bank. The back-end slave uses null requests for beats it refuses, so refused
and served beats keep their order and their responses.

The metadata RAM and every metadata path exist only when ``Cfg.pi_en`` is
set. In the lean build metadata beats on port 0 are dropped, port 1 streams
no metadata beats and the metadata window of the back-end slave answers
SLVERR.

Slot allocator
--------------

The slots are counted in three classes with caps. The caps and the walker
reserve are not set by hand: ``kh_buffer_cfg`` in ``rtl/kh_pkg.sv`` derives
them from the slot count.

=========  ================  ==========  =========  =============================
Class      Cap               128 slots   16 slots   Allocated by
=========  ================  ==========  =========  =============================
read       slots - slots/4   96          12         kh_media (``SlotAllocRead``),
                                                    as state MEDIA
write      slots - slots/4   96          12         port 0 at each chunk header,
                                                    as state HOST_FILL (from its
                                                    held slot)
firmware   max(2, slots/32)  4           2          firmware through the window,
                                                    as state FW_OWNED
=========  ================  ==========  =========  =============================

The walker reserve is ``max(walkers, slots/16)``, 8 at 128 slots and 4 at 16.
Open reads (the read cap minus the reserve), the firmware slots and the slot
held for port 0 must leave at least one slot per walker, so that commands
without a walker can never take every slot while write slots drain through
their media status. kh_buf_alloc checks at elaboration that the read cap is
above the reserve, that the reserve covers the walkers, and that
``(read cap - reserve) + firmware cap + 1 + walkers`` is at most the slot
count (97 of 128 and 15 of 16). The rule holds from 16 slots with 4 walkers
up.

An allocation takes the lowest free slot. Port 0 does not allocate through
the operation port. While it holds no slot and the write class is below its
cap, the allocator takes the lowest free slot for port 0 in a cycle in which
no other allocation is granted, and holds it. The held slot is removed from
the free map but stays FREE, keeps its class and owner fields, and is not
counted in the write class, so SLOT_STATE and the class counts do not show it.
A read allocation can therefore find the buffer full while one slot is held
for port 0. A clear drops the held slot with every other slot. The slot is
only taken in clocked cycles and is not part of ``busy_o``, so after a clear
the first header waits until its own valid has woken the unit and a slot is
held, about two cycles.

A read allocation with
``has_walker`` low is granted only while the read class holds fewer than 88
slots (cap minus ``Cfg.walker_reserve``, 8 at the layout size), so a command
that holds a walker can always get a slot. Only a FREE slot is allocated, and the owner table records
the tag of every allocated slot, so a slot never has two owners. An
assertion in kh_buf_alloc checks that every allocation takes a FREE slot.

The states and the path that moves a slot on:

===========  ==============================  ===================================
State        Entered by                      Left by
===========  ==============================  ===================================
FREE         any free below                  an allocation
HOST_FILL    port 0 at a chunk header        port 0 hand-off (MEDIA) or free
MEDIA        hand-off, or read allocation    read: ``SlotSetReady`` (READY);
                                             free by kh_media
READY        ``SlotSetReady``                port 1 chunk read (HOST_DRAIN),
                                             free by port 1 (drop) or kh_media
HOST_DRAIN   port 1 chunk read               free by port 1
FW_OWNED     firmware allocation             free by firmware
===========  ==============================  ===================================

The state of every slot and the free map stay in flops, because the
back-end checks and the search for the lowest free slot need every slot in
each cycle. MEDIA is held as two codes, one per class, so the class of a slot
in use follows from its state and is not stored. The owner tag of each slot
is kept in two ``kh_rf_1r1w`` register files of ``Cfg.slots`` entries of 9
bits (one ``fakeregfile_128x64`` each at the full size, flops at the layout
size): one is read by the operations and one by the firmware window, and
both take the same write.

Operations run in two stages:

=========  ==================================================================
Stage      Work
=========  ==================================================================
grant      round robin over the five clients (port 0, port 1, kh_media
           set-ready and free, firmware, kh_media allocation); the operation
           is registered and the owner table is read
execute    the check against the state, the owner and the caps, the update
           of state, free map, counts and owner, and the answer to the
           client
=========  ==================================================================

The owner written in the grant cycle is forwarded to the execute stage by one
compare, because the register file returns the old entry. An allocation and
the claim of port 0 share the single write port of the owner table. The
claim wins, and the allocation is answered with a retry: kh_media offers its
allocation again, and the firmware window retries it without reporting a
refusal. kh_media offers an allocation in every cycle until it is answered,
so a slot that a free opens goes to a waiting allocation before port 0 can
hold it. The offer granted in the cycle of a successful answer is dropped.

A free from any other state, from a path that does not own the state, or
with a tag other than the slot's owner, is refused. A refused operation from
kh_media is reported as an event (see Errors), a refused firmware free sets
OP_STATUS bit 1, and port 0 and port 1 assert that their final frees are
never refused.

Port 0: host writes
-------------------

Port 0 takes the stream ``BeatHdr``, data beats, metadata beats, with
``last`` on the final beat. It takes a header only while it holds a slot, and
claims that slot in the same cycle: the slot becomes HOST_FILL, write class,
with the header's tag as owner. While the write class is full no slot is held,
so the header waits and the stream stalls. Body beats are taken while the
crossbar queue and the chunk-end FIFO both have room. ``wr_beat_ready_o``
depends only on flops of kh_buf (the held slot, the chunk state, the queue
and FIFO levels), never on the offered beat, ``cancel_i`` or an allocator
operation. Data beat
``k`` is written to beat ``k`` of the slot and metadata beat ``m`` to
metadata row ``{s, m}``. kh_pi packs four PI records into each metadata beat,
so PI is always written as whole rows and never read, modified and written.

The final beat carries a chunk-end mark through the crossbar. Once that beat
is granted at its bank, port 0 asks the allocator to hand the slot on, and
offers it to kh_media on ``fill_o`` with the answer, when the slot is MEDIA.
It frees the slot instead, and hands nothing on, when the final beat has
``err`` set or when ``cancel_i`` of the tag was set one cycle before the
decision. kh_pi sets ``err`` on the last metadata beat of a Write chunk in
which any guard, application or reference tag check failed, so a failing
chunk never reaches kh_media, whatever the latency of the cancel bit. The
cancel bit only stops the chunks that follow. The cancel bit of the tag at the head of the
chunk-end FIFO is registered, so a new head waits one cycle before it can
end. A cancel that rises in that cycle is treated like one that rises just
after the hand-off, which kh_media handles for any slot it holds. A cancel in
mid-chunk therefore costs the rest of the chunk's beats, but the slot comes
back.

A header with ``fw_slot`` set names its slot. Port 0 takes the header, then
checks through the operation port that the slot is FW_OWNED by the same tag
and takes the first body beat only after the answer. It writes the slot and neither claims
its held slot nor hands off. If the check fails the chunk is written nowhere
and an internal-error event is raised for the tag. A firmware header also
waits for a held slot, so that the ready does not depend on the header's
fields.

``fw_hold_o`` is high while a firmware header is offered, while a firmware
chunk has been taken and its final beat has not yet been granted at its
bank, and while the check error of a firmware chunk has not been taken on
``evt_o``. kh_pi holds a few beats, so a chunk of one or two beats can leave
kh_dmard, which then reports the transfer done, before its header reaches
port 0. The top level therefore also counts the firmware headers that have
left kh_dmard and not yet been taken by port 0, and holds the events of admin
tags from kh_dmard toward kh_cmdctx while that count is not zero or the hold
is up (see Errors).

Port 1: host reads
------------------

A ``chunk_rd`` request is taken into a two-entry skid buffer, so
``chunk_rd_ready_o`` comes from flops, and port 1 works from the buffer's
head. The request names the slot in ``hdr.slot``. Port 1 moves the slot
from READY to HOST_DRAIN (the owner must match the tag) while the chunk
before it is still read, and keeps the answer until that chunk has issued
its last read, so chunks follow each other without a gap. It then streams the
header beat, the metadata beats when ``fmt.ms8`` is set (8 bytes per block,
the last beat carrying the rest), and ``data_bytes / 32`` data beats with
``last`` on the final one. The slot is freed once its last bank read is
granted. A firmware slot is checked for FW_OWNED and is not freed.

With ``hdr.drop`` set, port 1 frees the slot at once and streams nothing.

Read slots and cancel
~~~~~~~~~~~~~~~~~~~~~

A read slot leaves kh_media when it is delivered to a walker on
``rd_chunk``, and from then on only port 1 frees it. You must follow this rule
in every unit on the host read path:

* every chunk that a walker accepts on ``rd_chunk`` reaches port 1 as exactly
  one ``chunk_rd``, with ``drop`` set if the command was cancelled before its
  data was read;
* port 1 ignores ``cancel_i``. Once it has accepted a chunk read it reads the
  chunk to its end and frees the slot, and kh_pi and kh_dmawr drop the beats.

A slot that was delivered and partly read when its command is cancelled is
therefore still freed, by the read that is already under way.

Back-end slave
--------------

============================  ==============================================
Address                       Content
============================  ==============================================
``0x00000`` to ``0x7FFFF``    slot ``s`` at ``s * 4096``
``0x80000`` to ``0x81FFF``    PI of slot ``s`` at ``0x80000 + s * 64``
============================  ==============================================

A slot number at or above ``Cfg.slots`` is outside the map, at the layout
size every address from slot 16 (``0x10000``) and from ``0x80400`` on.

Each burst is checked when its address arrives and each beat when it is
issued to the banks. A write beat is written only if the whole burst is legal,
its strobes are all set and its slot is a read-class slot in MEDIA. A read
beat is read only if the burst is legal and its slot is a write-class slot in
MEDIA. Any other beat is a null request: it writes nothing, reads zero, and
makes the response SLVERR.

================================================  ===========================
Case                                              Response
================================================  ===========================
burst type not INCR, size not 32 bytes,           SLVERR on every beat
address not 32-byte aligned, burst crosses 4 KiB
address outside the map, metadata in the lean
build
write strobe not all ones                         that beat not written, B
                                                  SLVERR
slot not in MEDIA, or of the wrong class          beat not served, SLVERR
================================================  ===========================

The B response is sent once the last beat of the burst is granted at its
bank, so data written by the back end is in the RAM before the back end can
report its status. The back end must receive all R beats of a slot before it
returns the status that frees the slot, because beats are checked when they
are issued.

Slot operations from kh_media
-----------------------------

A ``SlotSetReady`` or ``SlotFree`` is granted by the allocator, carried out
in the next cycle and taken (``slot_req_ready_o`` high) in the cycle after
that, so a slot is READY before kh_media can deliver it. A refused operation
is taken only in the cycle after its error event has been taken on
``evt_o``. kh_media holds its done events while it has a set-ready or free
that kh_buf has not taken, so kh_cmdctx always receives the error of a
refused operation before the done event of its command. One set-ready or
free is taken every three cycles at most.

``SlotAllocRead`` is taken at once into a one-entry pending register and
answered on ``slot_rsp`` when a slot is granted. Set-ready and free
operations pass a waiting allocation, because a status behind it may be
what frees a slot. kh_media sends its next allocation only after the answer
to the previous one. ``slot_req_ready_o`` therefore depends on the offered
operation code for an allocation, and comes from flops for every other
operation.

Firmware window
---------------

Window 3 gives firmware its own slots, access to their beats through a
256-bit staging register, counters and the slot table. A slot or beat
command carries the enable epoch. The epoch counts the clears from kh_pm, so a
command written before a controller reset is refused as stale.

Firmware beats share port 2 (staging to slot) and port 3 (slot to staging)
with the back-end slave. When both offer a request in one cycle the back-end
beat goes in, and a firmware beat that has waited a cycle goes in at the next
request the port takes, so at most one back-end beat enters the port ahead of
it. A request that the crossbar queue has not taken keeps its source until it
is taken, so a W or R burst keeps its order and a held request stays stable.
Firmware read returns leave the port's return queue for the staging register,
in order with the R beats around them. The time bound of a beat command is
given with OP_STATUS in doc/interface.rst, and kh_buf_axi asserts that no
second back-end beat passes a waiting firmware beat.

======  =============  ======  =======  =====================================
Offset  Name           Access  Reset    Fields
======  =============  ======  =======  =====================================
0x000   EPOCH          RO      0        [7:0] enable epoch
0x004   SLOT_OP        WO      0        [31:24] epoch, [21:20] op (1 allocate,
                                        2 free), [18:10] owner tag (given on
                                        allocate, checked on free), [6:0]
                                        slot for free
0x008   BEAT_OP        WO      0        [31:24] epoch, [20] write (1 staging
                                        to slot, 0 slot to staging), [19]
                                        metadata row, [13:7] slot, [6:0] beat
                                        or metadata row
0x00C   OP_STATUS      RO      0        [0] busy, [1] last command refused,
                                        [2] refused as stale, [14:8] slot of
                                        the last allocation
0x010   CLASS_COUNT    RO      0        [7:0] read, [15:8] write,
                                        [23:16] firmware slots in use
0x014   ERR_STATUS     RW1C    0        [0] back-end SLVERR, [1] port check
                                        failed, [2] kh_media operation refused
0x018   ERR_ENABLE     RW      0        [2:0] raise ``irq_o`` for the
                                        matching ERR_STATUS bit
0x01C   CNT_CTRL       WO      0        [0] write 1 to clear the counters
0x020   BANK_SEL       RO      0        data bank selects, all 32 banks
0x024   META_SEL       RO      0        metadata RAM selects
0x028   PAYLOAD_WR     RO      0        data beats taken on port 0
0x02C   PAYLOAD_RD     RO      0        data beats sent on port 1
0x040   STAGE0-7       RW      undef.   staging register, word ``n`` at
                                        ``0x040 + 4n`` holds bits
                                        ``[32n+31:32n]``
0x200   SLOT_STATE     RO      0        slot ``s`` at ``0x200 + 4s``: [2:0]
                                        state (0 FREE, 1 HOST_FILL, 2 MEDIA,
                                        3 READY, 4 HOST_DRAIN, 5 FW_OWNED),
                                        [5:4] class (0 read, 1 write, 2
                                        firmware), [24:16] owner tag; a FREE
                                        slot, or a slot at or above
                                        ``Cfg.slots``, reads 0
======  =============  ======  =======  =====================================

A command written while OP_STATUS.busy is set is refused. A beat command on a
slot that is not FW_OWNED, or on a metadata row in the lean build, is refused,
and so is a free whose tag does not own the slot or that names a slot at or
above ``Cfg.slots``.
An allocation over the firmware cap is refused, and firmware tries again.
The counters are 32 bits and wrap. The buffer-activity target compares
``BANK_SEL + META_SEL`` with two accesses (one write, one read) per payload
beat, ``PAYLOAD_WR + PAYLOAD_RD``. Any other offset answers with an error.

Errors, reset and busy
----------------------

A failed check on port 0 or port 1 (a chunk read or a drop of a slot that is
not READY or is owned by another tag, a firmware chunk on a slot that is not
FW_OWNED), and a refused ``SlotSetReady`` or ``SlotFree`` from kh_media
(a free of another owner's slot included), raise one
``EvError`` event with Internal Error (SCT 0h, SC 06h) for the tag, and set
ERR_STATUS.

kh_cmdctx records an error only while its command is in flight, so every
error event of kh_buf is taken before the done event that it belongs to.
Each of the three cases keeps that order in its own way, and an assertion
in kh_buf checks each one:

* Port 1 reads nothing of a chunk that failed its check until its event has
  been taken, because the host done that kh_dmawr sends for the command
  needs that chunk's data. Note that read data of every command then waits
  on port 1 for as long as kh_cmdctx's event intake waits.
* A refused set-ready or free from kh_media is taken on ``slot_req`` only
  after its event has been taken, and kh_media sends no done event while it
  holds an operation that kh_buf has not taken.
* The host done of a firmware transfer comes from kh_dmard. The top level
  holds the events of admin tags from the cycle after a firmware header
  leaves kh_dmard's ``beat_o`` until port 0 has taken that header and
  ``fw_hold_o`` has fallen, that is until the final beat has been granted
  and the check error has been taken. kh_dmard offers a transfer's
  ``EvHostDone`` at the earliest in the cycle after the final beat leaves
  ``beat_o``, which follows the header, so the hold is always up first. An
  event that was offered before the hold rose stays offered, because it
  belongs to an earlier transfer whose chunk is already complete. Events of
  I/O tags are not held. XFER_EVT of a transfer into a slot therefore
  appears only once the transfer's data is in the RAM, and an assertion in
  kh_nvme checks that no done event of an admin tag is taken before its
  firmware chunk has finished.

``rst_ni`` and ``clr_i`` return every slot to FREE and empty every queue,
FIFO and pipeline stage. RAM contents are kept. While ``clr_i`` is high no
port takes a transfer. ``clr_i`` also advances the enable epoch.
``pm_ctl_i.drain`` changes nothing here, because the buffer only finishes
transfers that other units have issued. ``busy_o`` is high while any queue,
pipeline stage, FIFO, pending slot operation, firmware command or event holds
work.

Tests
-----

The unit testbench ``dv/unit/buf/tb_kh_buf.sv`` runs in both builds
(``buf`` and ``buf_seed3`` in the test table), and at the layout size
(``buf_small``, 8 banks and 16 slots). A reference model of the
buffer keeps the expected contents of every beat and metadata row, the state
and owner of every slot and the class counts, and every transfer is checked
against it.

=============================  =============================================
Part                           What it checks
=============================  =============================================
first cycle after reset        a back-end read in the first cycle after reset
                               is refused, window reads work, counts are 0,
                               every SLOT_STATE reads 0 (also after a clear)
write path                     port 0 chunks with and without PI, fill
                               contents, bank and row of every beat read from
                               the bank RAMs, back-end read in random bursts
read path                      back-end writes in random bursts, set-ready,
                               port 1 stream framing and data, metadata beats
                               and byte counts, short chunks
firmware                       allocate, staging write and read of a beat,
                               firmware chunks on port 0 and port 1 that do
                               not allocate or free, stale epoch, beat on a
                               slot not owned, firmware cap
SLVERR                         partial strobe (beat not written), wrong
                               class, wrong state, outside the map, 4 KiB
                               crossing, wrong size, unaligned, metadata in
                               the lean build, data unchanged afterwards
caps                           write cap stalls the header, full buffer,
                               open reads stop at the cap minus the reserve,
                               walker reads at the cap
err, cancel, drop              slot freed and nothing handed on
foreign chunk read             Internal Error event for the tag
free by another tag            kh_media frees of a MEDIA write slot, a MEDIA
                               read slot and a READY slot, a port 1 drop and
                               a firmware free, each by a tag that does not
                               own the slot: refused, event or OP_STATUS
                               bit 1, slot unchanged; the owner then frees it
error order                    a refused free and a refused set-ready from
                               kh_media, with ``evt_ready_i`` held low for
                               40 cycles: neither is taken on ``slot_req``
                               until its event has been taken; a one-beat
                               firmware chunk on a slot that is not
                               FW_OWNED keeps ``fw_hold_o`` up until its
                               event has been taken; a good firmware chunk
                               keeps it up until its final beat is in the
                               bank; every offered firmware header finds
                               the hold up (checked in every part)
firmware under back-end load   back-end reads and writes without gaps while
                               firmware writes and reads 32 beats: data kept,
                               each command done within the bound of
                               OP_STATUS as seen through the window
buffer activity                streaming traffic on all four ports: bank and
                               payload counters equal the testbench's own
                               counts, and the accesses per payload beat stay
                               at or below 2 x 1.05
four ports at once             16 slots (3 at the layout size) through each
                               port at the same time
                               with no gaps on the inputs: every port keeps
                               at least 0.9 beats per cycle (0.94 to 0.99
                               measured) while the streams meet at the banks
random                         all four ports and firmware at once with
                               backpressure on every output, errors, cancels
                               and drops; no slot handed out twice
reset and clear                reset and clear in mid-traffic, stale epoch
                               after clear, traffic again afterwards, busy
                               low at the end
=============================  =============================================

The testbench also checks the fixed read latency on both read ports in every
cycle. A second testbench, ``dv/unit/pi_buf/tb_kh_pi_buf.sv`` (``pi_buf``),
feeds Write chunks in the extended host format through kh_pi into port 0,
with 512+8 and 4096+8 formats and ``cancel_i`` held low. A chunk with a bad
guard on its last block gives a Guard Check event from kh_pi and no fill, its
slot is free again, and the next chunk of the command is handed on. A
one-beat firmware chunk on a slot that is not FW_OWNED, with kh_buf's event
held back for 30 cycles, must find ``fw_hold_o`` up from the cycle after
its last beat enters kh_pi (where kh_dmard would report the transfer done)
until the check error has been taken. The measured activity is 2.02 accesses per payload beat for full
chunks of 512-byte blocks with PI (``make test``, test ``buf``). A cycle
watchdog stops every run.
