kh_dmard
========

kh_dmard moves host data into the buffer path. It takes segments from the
walkers, cuts them into host reads, puts the R data back in order, and drains
each command as a dense host stream of chunks toward kh_pi. The unit keeps 8
stream contexts, 64 read tags and a 32 KiB reorder RAM.

================== ==========================================================
Module             Job
================== ==========================================================
kh_dmard           stream contexts, burst cutting and issue, tag accounting,
                   drain scheduler, events and walker release
kh_dmard_reorder   R intake, four bank write queues and four reorder banks
kh_dmard_align     drain pipeline, realigner and output queue
================== ==========================================================

Streams and walker release
--------------------------

The first segment of a command opens a stream context, and the walker's later
segments go to the same context until its end mark. A context holds a queue
of 8 segments, a queue of 4 chunk headers, the command's burst list and its
state. The end mark is queued like a segment, and the walker is released on
``rel_o`` as soon as its end mark is queued. kh_dmard then finishes the
command's drain by itself. With 8 contexts a released walker can take a new
4 KiB Write while earlier commands still wait for their data, so four walkers
sustain one 4 KiB Write every 128 cycles with 1 us of host latency.

A new command waits on ``seg_i`` while all 8 contexts are in use.

Bursts
------

The head segment of each context is cut into bursts of at most 512 bytes that
never cross a 512-byte host address boundary, so no burst touches more than
16 bus words. Each burst takes the lowest free tag, and ARID [5:0] is the tag.
Each context keeps 2 of the 64 tags for itself and the other 48 are shared.
The context the drain waits on has drained every burst it issued, so it can
always use its own two tags to issue its next burst. Issue is round-robin
between contexts, one burst per cycle at most, through a two-entry AR queue.

Reorder RAM
-----------

The reorder RAM is four single-port banks of 256 x 256 bits (``kh_sram_sp``).
Beat b of tag t is in bank b[1:0] at row {t, b[3:2]}. An R beat goes by its
ID and its beat count into a write queue of 4 in front of its bank, so beats
of different IDs may interleave in any order. A drain read has the bank
unless the bank's queue holds 3 or more beats. ``r_ready`` is high while every
queue has room. A burst is complete when all its rows are written.

Drain
-----

The drain serves one chunk at a time. It starts a chunk of a context when
the chunk's header is queued, its last segment has arrived, its first burst
is complete and the output queue has room. It then reads the context's
bursts in issue order, one beat per cycle, each once its burst is complete,
and sends a header beat followed by the chunk's data beats. Between chunks it
picks the next context round-robin, so the drain can switch streams at every
chunk boundary. A chunk starts only once all its segments are in kh_dmard, so
the drain never waits on ``seg_i``, which a walker blocked behind another
walker can hold.

The pipeline has a scheduling stage (bank read), the RAM stage, a register on
the RAM output, and a one-stage realigner. The realigner rotates each beat so
that its first valid byte follows the bytes held back from the previous beat,
and emits a full 32-byte beat whenever it has one. A chunk's final beat has
``last`` and carries the remaining bytes. When the final input beat leaves
more than 32 bytes, one more cycle sends the rest. The residue is always
empty at a chunk boundary, so one realigner serves every stream. Space in the
8-entry output queue is reserved for each operation before it starts.

The output stream follows the stream format toward kh_pi: ``BeatHdr`` with the
header in ``data[136:0]``, then ``BeatData`` beats of 32 bytes except the
final one, ``last`` on the final beat.

Host done, errors and cancel
----------------------------

``EvHostDone`` is sent once per command when its end mark has been taken,
every burst has been drained and the chunk's final beat has left on
``beat_o``. An R SLVERR sends ``EvError`` with Data Transfer Error (SCT 0h,
SC 04h) once for the command, which is then dropped.

A set ``cancel_i`` bit of the command's tag, an SLVERR or ``pm_ctl_i.drain``
drops a context: its queued segments are thrown away and no more bursts are
issued, issued bursts still complete, and their data is thrown away. If a
chunk of the command is open, its stream ends at once with a final beat that
has ``last`` and ``err`` set and ``bytes`` = 0, so that kh_buf port 0 frees
the slot it is filling. Chunks that have not started send nothing. Host done
follows once every issued burst is back.

``busy_o`` is high while a context is open, a tag is in use, or an AR, beat,
event or release is waiting.

Limits
------

* A chunk is started only once all its segments are queued, and a context
  queues 8 segments. A chunk made of more than 8 segments (an SGL with many
  short descriptors) cannot start until its earlier segments have been issued,
  so when every context holds such a chunk and the shared tags are used up the
  path deadlocks. PRP chunks have at most 3 segments. No test covers a chunk of
  more than 8 segments.
* kh_dmard.sv holds more than 600 lines of logic and is not yet split.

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
channel busy on at least 90% of 20,000 cycles (99.2% in ``make test``, test
``dmard``).
