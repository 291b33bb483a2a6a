kh_dmard
========

kh_dmard moves host data into the buffer path. It takes segments from the
walkers, cuts them into host reads, puts the R data back in order, and drains
each command as a dense host stream of chunks toward kh_pi. The unit keeps 8
stream contexts, 64 read tags and a 32 KiB reorder RAM.

================== ==========================================================
Module             Job
================== ==========================================================
kh_dmard           intake, stream contexts, drain scheduler, events and
                   walker release
kh_dmard_issue     burst cutting and issue, tag accounting, burst lists
kh_dmard_segq      segment queues of all contexts in one register file
kh_dmard_reorder   R intake, parking register and four reorder banks
kh_dmard_align     drain pipeline, realigner and output queue
================== ==========================================================

Streams and walker release
--------------------------

The first segment of a command opens a stream context, and the walker's later
segments go to the same context until its end mark. A context holds a queue
of 8 segments, a queue of 4 chunk headers, the command's burst list and its
state. The segment queues of all contexts share one register file behind a
head register per context, so a context whose head segment is taken cannot
issue in the next cycle, and the header queues share another. The end mark is queued like a segment, and the walker is released on
``rel_o`` as soon as its end mark is queued. kh_dmard then finishes the
command's drain by itself. With 8 contexts a released walker can take a new
4 KiB Write while earlier commands still wait for their data, so four walkers
sustain one 4 KiB Write every 128 cycles with 1 us of host latency.

A new command waits on ``seg_i`` while all 8 contexts are in use. Segments
enter through a skid buffer (``kh_skid``), so ``seg_ready_o`` comes from a
flop. It is low in the first cycle after reset, and a segment offered then is
taken in the second.

Bursts
------

The head segment of each context is cut into bursts of at most 512 bytes that
never cross a 512-byte host address boundary, so no burst touches more than
16 bus words. Each burst takes the lowest free tag, and ARID [5:0] is the tag.
Each context keeps 2 of the 64 tags for itself and the other 48 are shared.
The context the drain waits on has drained every burst it issued, so it can
always use its own two tags to issue its next burst. Issue is one burst per
cycle at most, through a two-entry AR queue. Once a context has issued a burst
of a chunk, it keeps the issue slot until the chunk's last burst is issued, as
long as it can issue. Otherwise issue is round-robin between contexts. A
chunk's bursts therefore leave together and are complete at about the same
time, so the drain does not wait on bursts spread between other chunks while
finished bursts hold their tags.

A context can issue when its head segment is valid, the AR queue has room and
the tag rule in force lets it take a tag. A context that holds the issue slot
but may not take a tag has no request, so it gives up the slot in the same
cycle and takes it back once it can issue again.

Layout size
~~~~~~~~~~~

At the layout size the 8 tags cannot hold a reserve per context, and 2 tags
are kept instead for the chunk that the drain is locked on. The rule is:

* A burst of the locked chunk may take any free tag while that chunk still
  issues, that is while its chunk-end count is zero and the drain is not in
  the extra cycle that sends the rest of the chunk's final beat. In that cycle
  the chunk is fully drained, and a zero count belongs to the next chunk.
* Any other burst takes a tag only while more than 2 are free.

The locked chunk's context also goes ahead of the held context and of the
round robin. A held context moves the round robin past the others on every
grant, so without this the burst that the drain waits for could be passed
over for as long as the host holds AR back.

While the drain waits for a burst of its locked chunk that is not yet issued,
every earlier burst of the chunk is drained and no tag is freed, because only
the locked chunk pops. Every other burst was taken with more than 2 free, so
at least 2 tags are free. If the burst's segment is at the head of the
context's queue, the burst is issued in the first cycle in which the AR queue
has room. If the segment is still being read from the segment file, the
refill takes one more cycle. An assertion in ``kh_dmard_issue`` checks this
bound of 2 cycles with AR room.

Reorder RAM
-----------

The reorder RAM is four single-port banks of 256 x 256 bits (``kh_sram_sp``).
Beat b of tag t is in bank b[1:0] at row {t, b[3:2]}. An R beat is registered
in an intake stage while the beat count of its ID is read from a register
file, so beats of different IDs may interleave in any order. The beat count
is written back in the same stage, and a beat of the same ID in the next
cycle takes the written value from a forwarding register. The beat is written
to its bank from this stage. If the drain reads that bank in the same cycle,
or a parked beat is waiting for that bank, the beat goes into the parking
register instead. A parked beat has its bank in the next cycle, because the
drain does not read the bank of a parked beat. Since at most one beat
arrives per cycle, one parking register serves all four banks, and a beat
can be parked in the cycle in which the previous one is written. So a bank
can take a parked beat and another bank the beat in R1 in the same cycle.
``r_ready`` comes from flops and is high while the done queue holds at most 6
bursts. The banks never hold R back.

The last beat of a burst enters a done queue of 8 with a mark that tells
whether a beat is parked after that cycle. The mark of every waiting burst is
cleared when the parked beat is written, and a burst is complete when its
mark is clear, so every one of its beats is then in its bank. Bursts complete
in the order of their last beats.

Drain
-----

The drain serves one chunk at a time. It starts a chunk of a context when the
chunk's header is at the head of the context's header queue, the context's
first burst is complete and the output queue has room. It does not wait for
the chunk's last segment, so a chunk may hold any number of segments (an SGL
of 1-byte data blocks gives one segment per byte). Once started, the drain
stays with the chunk and reads the context's bursts in issue order, one beat
per cycle, each once its burst is complete, and sends a header beat followed
by the chunk's data beats. The drain can switch streams at every chunk
boundary.

Between chunks the drain picks, round robin, among the contexts that can
start a chunk and whose head chunk is fully issued, that is whose chunk-end
burst has been issued. Only when none of them can start does it pick, round
robin, any context that can start. A dropped context, which only throws its
bursts away, counts as fully issued. Each context counts its chunk-end bursts
that are issued and not yet drained (3 bits, at most 5: four queued chunk
headers and the chunk being drained). The count steps up at the issue of a
burst with ``chunk_end`` and down when the drain, or the throw-away of a
dropped context, pops one, so the pick always sees the pop of the previous
chunk's last burst. Because bursts drain in issue order, a count above zero
means that the head chunk is fully issued. Without this preference the drain
could lock onto a chunk whose later bursts were not yet issued while complete
bursts of chunks that it would take later held every shared tag, and that
chunk would then issue through the 2 tags its context keeps, one pair per host
latency. The preference cannot starve the one chunk that is still arriving:
``seg_i`` stays with that chunk's walker, so the other contexts hold a fixed
number of queued chunks, which drain, and the incomplete chunk is then the only
one that can start.

Each context keeps its first two bursts in flops with what the drain needs of
them (last beat, first lane, byte counts of the first and last beats, chunk
end). The drain reads the first. When it takes the final beat of a burst the
second moves up, and the burst after it is read from the link register file,
which holds for every tag the burst issued behind it. A burst of one beat
that follows another burst of one beat waits one cycle for that read, so
bursts of one beat drain at one beat per two cycles and longer bursts at one
beat per cycle.

A started chunk may wait for a burst that is not yet issued or a segment that
has not yet arrived. Two rules make sure these always come:

* kh_ptrwalk keeps the segments of one chunk together on ``seg_i``. Once a
  walker has sent a ``chunk_start`` segment without ``chunk_end``, no other
  walker sends anything until that walker's ``chunk_end`` segment or end mark.
  So at most one chunk in kh_dmard is incomplete, and ``seg_i`` can only offer
  a segment of that chunk while it is open. An assertion checks this at the
  intake.
* Each context keeps 2 tags for itself. Bursts are issued and drained in
  order, so when the drain waits for a burst that is not yet issued, every
  earlier burst of its context has been drained and both reserved tags are
  free. At the layout size the 2 tags kept for the locked chunk give the
  same guarantee (see Layout size above).

A complete chunk therefore drains without anything from ``seg_i``, and an
incomplete chunk gets its segments because ``seg_i`` is locked to its walker
and its context's queue empties as bursts issue. Every other wait at the
intake (a free context for a new command, room in a segment or header queue)
is a wait for complete chunks to drain.

A walker sends an end mark inside a chunk only when it stops on a cancel, a
drain or its own error. kh_dmard then drops the stream at once, as it does on
``cancel_i``, so the drain never waits for a cancel that has not yet arrived.

The following cases were worked through this rule:

================================ ==============================================
Case                             Outcome
================================ ==============================================
every walker with a 4 KiB chunk  The chunks pass ``seg_i`` one after another.
of 64 segments                   The open one issues into its reserve and the
                                 shared tags, its drain starts on the first
                                 burst and frees tags as it goes, and the
                                 walker keeps sending until ``chunk_end``.
write-slot cap reached           kh_buf port 0 holds the header beat, the
                                 output queue fills and the drain stops. The
                                 open chunk's walker stops when its context is
                                 full. Write slots return on back-end status,
                                 which does not depend on kh_dmard.
cancel inside an open chunk      The context drops, the drain ends the chunk
                                 with an error final beat, the walker's end
                                 mark ends the chunk on ``seg_i``, and issued
                                 bursts are received and thrown away.
walker waits for a list read     ``seg_i`` stays with that walker, so other
inside a chunk                   walkers wait. It is slower, not a deadlock.
                                 kh_ptrwalk avoids it where it can.
================================ ==============================================

The pipeline has a scheduling stage (bank read), the RAM stage, a register on
the RAM output, and a one-stage realigner. A chunk's header is read from the
header file in the scheduling stage and takes the place of RAM data in the
next two. No stage holds, because space in the output queue is reserved
before an operation enters. The realigner rotates each beat so
that its first valid byte follows the bytes held back from the previous beat,
and emits a full 32-byte beat whenever it has one. A chunk's final beat has
``last`` and carries the remaining bytes. When the final input beat leaves
more than 32 bytes, one more cycle sends the rest. The residue is always
empty at a chunk boundary, so one realigner serves every stream. Space in the
4-entry output queue is reserved for each operation before it starts. An
entry is taken when the operation enters and returned in the cycle after its
beat leaves, 4 cycles later when ``beat_ready`` stays high, so 4 entries are
enough for one beat per cycle.

The output stream follows the stream format toward kh_pi: ``BeatHdr`` with the
header in ``data[136:0]``, then ``BeatData`` beats of 32 bytes except the
final one, ``last`` on the final beat.

Host done, errors and cancel
----------------------------

``EvHostDone`` is sent once per command when its end mark has been taken,
every burst has been drained and the chunk's final beat has left on
``beat_o``. A burst is drained, or thrown away in a dropped stream, only after
its last R beat, SLVERR beats included, so the done event always follows every
R beat of the command's bursts. An R SLVERR sends ``EvError`` with Data Transfer Error (SCT 0h,
SC 04h) once for the command, which is then dropped. The error always leaves
before the command's ``EvHostDone``, because the slave error is registered
while its burst is still counted in the stream, both events leave through one
register, and a stream offers its error ahead of its done event. An assertion
checks that a slave error names an open stream that has not yet raised its
done event.

A set ``cancel_i`` bit of the command's tag, an SLVERR or ``pm_ctl_i.drain``
drops a context: its queued segments are thrown away and no more bursts are
issued, issued bursts still complete, and their data is thrown away. If a
chunk of the command is open, its stream ends at once with a final beat that
has ``last`` and ``err`` set and ``bytes`` = 0, so that kh_buf port 0 frees
the slot it is filling. Chunks that have not started send nothing. Host done
follows once every issued burst is back.

At the top level, the events of admin tags can wait while a firmware chunk
is between ``beat_o`` and the bank RAM of kh_buf (see the errors section of
kh_buf). kh_dmard has one event register, so an I/O event behind a held
admin event waits as well.

``busy_o`` is high while a context is open, a tag is in use, or an AR, beat,
event or release is waiting.

Storage
-------

Tables that are read and written at most one entry per cycle are register
files (``kh_rf_1r1w``). Every entry is guarded by a flop that reset and
``clr_i`` zero, and a clear also zeroes the valid of every pipeline stage.

================  ================  ========================================
Table             Entries x bits    Guard and access
================  ================  ========================================
beat count        tags x 4          ``started`` flop per tag; read on R,
                                    written one cycle later
tag to context    tags x 3          written at issue, read on an SLVERR beat
burst link        tags x 28         tag and drain record of the next burst;
                                    written at issue, read as a second burst
                                    moves up (tags x 25 at the layout size)
segment queues    64 x 79           head in flops per context; read as a
                                    head is taken
chunk headers     32 x 137          count per context; read as the drain
                                    starts a chunk
================  ================  ========================================

The tag free map, one done flag per tag, the first two bursts of each
context, the parking register and the 4-entry output queue stay in
flops. The free map and the done flags are needed for every tag, or for the
head of every context, in the same cycle, and the queues have 8 entries or
fewer.

Limits
------

* kh_dmard relies on kh_ptrwalk to keep each chunk together on ``seg_i``. A
  walker that waits for a list read inside a chunk holds ``seg_i`` until the
  read returns.
* At the layout size there are 8 tags, fewer than the 16 that the reserve of
  2 per context needs, so 2 tags are kept for the locked chunk instead. This
  rule was added after ``top_small_mixed`` hung with the chunk 0 rule of
  kh_media. It is checked by ``dmard_small`` and the assertion above, but its
  RTL has not had an independent review.
* The bound on the issue of a waited-for burst is asserted at the layout size
  only. At the default size the context's own 2 tags guarantee the issue, but
  the held context and the round robin can put it behind other bursts, so the
  wait has no bound of a few cycles there.

Tests
-----

``dv/unit/dmard/tb_kh_dmard.sv`` (tests ``dmard`` and ``dmard_seed2``, both
builds) drives four walker models and a host memory model that answers by
ARID in any order, interleaves R beats between IDs, adds random latency and
injects SLVERR. The testbench cuts the segments into bursts itself and
checks each AR against its own list (address, beat count, no 512-byte
crossing, no tag in use twice), and checks the stream byte for byte against a
byte-level model of the host stream, with every header, ``last`` and beat
size. It covers dword and byte offsets such as 0x1004, all three chunk sizes,
split segments, SLVERR (no data of a failed burst passes, one error event),
cancels (error final beat, no bursts issued after the cancel), a reset in
mid-traffic with a segment taken in the first cycle after reset, release of 8
walkers with open commands while the drain is stalled, the tag reserve (with
4 streams open and the drain stalled, exactly 64 - 4 x 2 tags held), and the
rate: 4 KiB Writes on four walkers with 480 cycles of latency keep the R
channel busy on at least 90% of 20,000 cycles (99.1% in ``make test``, test
``dmard``). The walker models keep each chunk together on ``seg_i``. Chunks of
64-byte segments on every walker, 1-byte and odd-length segments, and walkers
that stop inside a chunk before their cancel reaches kh_dmard are also
covered. A clear is pulsed 8 times, 0 to 3 cycles after the last beat of a
burst, with a new command offered in the first cycle after it. Cancels land
while a burst of the command is half arrived, and that phase fails if none
does. Assertions check the chunk-end count of each stream at every pop, at every
chunk-end issue and when the stream is released.

``dmard_small`` runs the same test at the layout size (8 tags). The rate check
is reported as not run there, because 8 tags cannot cover the latency. In
place of the per-context reserve check, the testbench checks the layout-size
rule at every issue. It finds each burst's command and chunk in its own cut of
the segments, follows the chunk that the drain starts on each stream, and
fails if a burst outside the locked chunk takes a tag while 2 or fewer are
free. It also fails if a waited-for burst whose segment is at the head is not
issued in the first cycle with AR room. A further phase stalls the drain with
8 streams open, the eighth on a chunk whose walker holds back its fourth
segment, and then releases the drain. Once the drain waits on that chunk and
the other streams have taken their 6 tags, the segment is sent. The phase
fails unless the burst takes one of the 2 kept tags while another stream holds
the issue slot at the limit. With seed 1 this happens in the first round, and
29,410 bursts take one of the last 2 tags over the whole test (``make test``,
test ``dmard_small``).

The test fails on each of two deliberate faults, applied to a copy of the RTL
and listed here only as test bugs:

================================  =============================================
Fault                             Failure
================================  =============================================
the flush cycle counts as         a burst of the locked stream's next chunk
issuing (the rule before the      takes a tag with 2 free (rule check)
flush cycle was excluded)
a held stream keeps the issue     the waited-for burst is not issued in a
slot while it may not take a      cycle with AR room (round 0 of the kept-tag
tag, and the locked chunk does    phase)
not go first
================================  =============================================

The sequential Writes of ``top_perf_seq`` (``make test``) carry payload on
these shares of the open host R cycles, where the last column is the share of
the probe class "no read tag, drain waits for the burst at its head":

====  ===========  ===========  ==================================
Seed  Default      Lean         Drain waits for its head burst
====  ===========  ===========  ==================================
1     96.1%        95.6%        3.06% and 3.30%
2     96.0%        97.3%        2.87% and 1.92%
3     96.2%        97.8%        2.75% and 1.77%
====  ===========  ===========  ==================================

``top_sgl_short`` (default build) runs Reads and Writes whose SGLs hold 4 KiB
chunks of 64-byte data blocks, 1-byte and odd-length blocks mixed with bit
buckets, and both on four walkers at once, and checks host memory and media
data against the reference model.
