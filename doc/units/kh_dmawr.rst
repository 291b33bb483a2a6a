kh_dmawr
========

kh_dmawr moves data from the buffer to host memory. It takes host segments
from the walkers (``seg_i``), asks kh_buf port 1 for each chunk
(``chunk_rd_o``), takes the chunk's host stream from kh_pi (``beat_i``),
realigns it to host addresses and writes it in AXI bursts of at most 512
bytes. It counts the bursts of each command and reports ``EvHostDone`` when
the command's end mark has been accepted and every burst has its write
response. The unit has no firmware window.

The unit is split into ``kh_dmawr`` (segment intake, walker queues, chunk
reads, walker release, address FIFO), ``kh_dmawr_trk`` (command trackers,
burst table, burst index pool, write responses, events), ``kh_dmawr_plan``
(burst planner) and ``kh_dmawr_align`` (realigner and W channel).

Segments and chunk reads
------------------------

An accepted segment is queued in its walker's queue (4 entries per walker).
At acceptance its bursts are counted in its command's tracker (DR-2): a data
segment of ``len`` bytes at page offset ``offset`` has
``(offset mod 512 + len + 511) / 512`` bursts, a bit-bucket segment and an end
mark have none. The first segment of a command takes a free tracker, and the
walker stays bound to it until its end mark. An accepted end mark marks the
tracker, and the walker is released at once on ``rel_o``. The tracker then
owns the rest of the command.

The first segment of a chunk (``chunk_start``) also queues the chunk header.
The header goes out on ``chunk_rd_o`` in acceptance order, and the walker is
recorded in the stream order FIFO, so the chunks arrive from kh_pi in the
order in which they were requested. If the command is cancelled, or a drain is
in progress, when the request is loaded into its output register, it goes out
with ``hdr.drop`` = 1. kh_buf then frees the slot without reading it and sends
no stream for that chunk.

Note that the stream is served one chunk at a time, so kh_dmawr must receive
every segment of the chunk at the head of the stream order before it can move
to the next chunk. ``seg_i`` must therefore carry a chunk's segments without
segments of other walkers in between, from its ``chunk_start`` segment up to
its ``chunk_end`` segment or the walker's end mark. A walker that stops inside
a chunk sends drop segments for its held chunks before its end mark, so the
next ``chunk_start`` segment of the same walker also closes the open chunk, and
the rest of its stream is drained. End marks outside a chunk may come at any
time. If another walker's segments were mixed into a chunk,
and that walker got more than 4 segments ahead, its full queue would hold
``seg_i`` and the unit would stop.

Bursts
------

The planner works through the chunks in stream order. For each chunk it takes
the current walker's segments one beat per cycle. A beat ends at the end of
the 32-byte bus word, at the end of the segment or at a 512-byte address
boundary. A burst ends at a 512-byte boundary or at the segment end, so it is
at most 16 beats long and never crosses 4 KiB. At the first beat of a burst
the planner takes a free burst index (``Cfg.wr_bursts`` = 64, handed out round
robin), writes the burst table entry that maps the index to the tracker, and
queues the AW with ``AWID[5:0]`` = index, INCR, 32-byte beats. The AW is
queued up to four operations ahead of its data, so the next burst is granted
by the write multiplexer while the current one still sends data.

A bit-bucket segment becomes one skip of its length: its stream bytes are
consumed and nothing is written. A command that is cancelled (``cancel_i``) or
drained issues no new burst: at the next burst boundary the rest of the
segment becomes a skip, its remaining bursts are taken off the tracker, and so
are all its later segments. Bursts already issued complete normally. The
stream of a chunk that was requested is always consumed to its end.

If a walker's end mark arrives inside a chunk (the walker stopped on a cancel
or an error), the rest of that chunk's stream is drained. An end mark that
sits at the head of a queue outside a chunk belongs to a finished command and
is dropped.

Realigner
---------

``kh_dmawr_align`` holds one stream beat and the position of the next unread
byte in it. For a write of ``n`` bytes to lanes ``lo`` to ``lo + n - 1`` it
rotates the held beat and the incoming beat, 64 bytes in all, by
``(position - lo) mod 64`` bytes in one six-level byte shifter, and sets WSTRB
for exactly those lanes. If the held beat has fewer than ``n`` bytes left, the
incoming beat is taken in the same cycle and becomes the held beat. A beat
with all bytes read counts as empty, so the next byte comes from the stream.
This handles any offset of the host address against the stream, a partial
final beat of a chunk (4104-byte chunks end with 8 bytes), and PI records that
straddle host pages, which are only bytes to this unit. One W beat leaves per
cycle while the stream keeps up.

Write responses and events
--------------------------

``b_ready`` is high except in reset and during ``clr_i``. B responses may come
in any order. Each one frees its burst index and lowers its tracker's count by
one. SLVERR or DECERR makes the tracker send one ``EvError`` with Data
Transfer Error (SCT 0h, SC 04h) for the command, only the first time. A tracker
whose end mark has been accepted, whose count is zero and whose error, if any,
has been sent, sends ``EvHostDone`` and is freed. Errors go before done
events, so a command's error always comes before its ``EvHostDone``.

====================  ==========  =========================================
Storage               Entries     Contents
====================  ==========  =========================================
walker queues         4 x 4       tag, tracker, page, offset, length, burst
                                  count, bit-bucket, chunk-end, end mark
chunk headers         2           header and walker
stream order          4           walker and drop flag
trackers              16          tag, burst count, end, error flags
burst table           64          tracker per burst index
operation FIFO        4           realigner operations
AW and W FIFOs        4 and 2     AXI address and data
====================  ==========  =========================================

Everything is in flops (the burst table is 256 bits). The tracker count of 16
is a parameter (``NumTrk``), because the configuration has no field for it. A
segment that needs a new tracker waits while all 16 are in use.

Drain, reset and clear
----------------------

During a drain (``pm_ctl_i.drain``) the unit keeps taking segments and
streams, but issues no new burst and sends every chunk request with
``hdr.drop`` = 1. ``busy_o`` falls when every issued burst has its response
and every event has been taken. ``rst_ni`` and ``clr_i`` return every queue,
tracker, index and the realigner to their reset state. No segment, stream beat
or B response is accepted during reset, during ``clr_i`` or in the first cycle
after reset.

Tests
-----

``dv/unit/dmawr/tb_kh_dmawr.sv`` (test ``dmawr`` in ``dv/tests.txt``, both
builds) has four walker models that cut commands into segments at 4 KiB pages
and chunk ends and take turns on ``seg_i`` at chunk boundaries, a buffer and
PI model that answers each chunk read with its header and host stream, and a
host memory that takes W only behind an accepted AW, as the write multiplexer
does, and answers B out of order after a random latency. Every written byte is
checked against the expected host memory: right value, right command, written
exactly once, nothing outside the command's buffer, and nothing after its
``EvHostDone``.

======================  =============================================================
Phase                   What it checks
======================  =============================================================
alignment 0 to 63       two 4160-byte chunks at page offsets 0 to 31 and 4065 to
                        4095, random short last chunk, WSTRB on first and last beats
aligned 4 KiB           32 KiB commands, four walkers
512 B and mixed         512-byte chunks, 4096, 4104 and 4160-byte chunks, random
                        offsets and lengths
bit buckets             byte-granular extents across pages and bit buckets
backpressure 1 to 4     gaps on ``seg_i`` and the stream, backpressure on AW, W,
                        ``rel_o``, ``chunk_rd_o`` and events, B latency up to 400
late data and late B    stream held back, B after 300 to 600 cycles: done waits for
                        every B although the end mark came long before (DR-2)
stale end marks         end marks of finished and empty commands queued behind a long
                        chunk of the same walker
SLVERR                  one error event per command, before its done event
cancel                  cancels at random times, before and after the walker's
                        release, drop on chunk reads, done after every issued burst
cancel inside segments  32 KiB commands with W held back, every command cancelled:
                        at most 5 AWs of a command after its cancel
64 outstanding          B after 3000 cycles: exactly 64 bursts open at once
rate                    32 KiB commands, B after 480 cycles, no backpressure
reset in traffic        ``rst_ni`` in mid-traffic, traffic from the first cycle after
drain and clear         drain with bursts open, ``busy_o`` low, ``clr_i``, traffic
======================  =============================================================

Other walkers' end marks are sent in the middle of a chunk as well. The test
fails unless it has reached dropped chunk reads, chunks cut by an end mark,
stale and swept end marks, and cancels at a burst boundary inside a segment
(it counts these in the planner).

Every ``EvHostDone`` is checked against the model: the end mark was accepted,
no AW, W or B of the command is open, its error event came first, and every
byte of a command that was not cancelled was written. Each ``rel_o`` is
checked against the walker's end mark.

The rate phase measured 99.2% of cycles with a W beat over 20,000 cycles
(``make test``, test ``dmawr``), against 90% required. The header beat of each
chunk costs one cycle in 129.
