kh_pi
=====

kh_pi inserts, strips and checks end-to-end protection information (PI) on
the host side of the buffer, at 32 bytes per cycle in each direction. The
write side turns the extended host stream from kh_dmard into buffer data beats
and PI records for kh_buf port 0. The read side turns the data and records
that kh_buf port 1 reads from a slot back into the host stream for kh_dmawr.
The unit has no firmware window and no RAM.

The unit is split into ``kh_pi`` (the two sides and the event merge),
``kh_pi_wr``, ``kh_pi_rd``, ``kh_pi_out`` (the output skid and failure event
that both sides share), ``kh_pi_pack`` (the qword packer), ``kh_pi_crc``
(one guard step over 256 bits) and ``kh_pi_chk`` (the record checks). In the
lean build (``Cfg.pi_en`` = 0) none of these is generated: each stream passes
through one ``kh_skid`` and no event is ever raised.

Formats
-------

The chunk header beat decides how a chunk is handled. It is passed on
unchanged in both directions.

==========================================  ==========================  ==========================
Header fields                               Write side                  Read side
==========================================  ==========================  ==========================
``fmt.ms8`` = 0                             pass through                pass through
``fmt.ms8`` = 1, ``pract`` = 1, type 1-3    generate PI                 check, then strip PI
``fmt.ms8`` = 1, ``pract`` = 1, type 0      split, no checks            merge, no checks
``fmt.ms8`` = 1, ``pract`` = 0              split, check per ``prchk``  merge, check per ``prchk``
==========================================  ==========================  ==========================

"Split" means that the 8 bytes after each block are taken out of the host
stream and kept as that block's record. "Merge" puts each record back after
its block. Blocks are 512 bytes (``fmt.lbads_4k`` = 0, eight blocks per 4 KiB
chunk) or 4096 bytes (one block per chunk). ``fmt.pi_first`` has no effect,
because with 8 bytes of metadata the first and the last 8 bytes are the same.

Record layout
-------------

A record is 8 bytes, held in the buffer in the order in which the bytes
appear in the host stream. Each field is big-endian, as in T10-DIF:

=====  ===========  ==============================================
Bytes  Field        As a 64-bit value, byte 0 most significant
=====  ===========  ==============================================
0-1    guard        [63:48]
2-3    app tag      [47:32]
4-7    ref tag      [31:0]
=====  ===========  ==============================================

In a metadata beat, record 4j+i of the chunk sits in bytes 8i to 8i+7
(``data[64*i+63:64*i]``), and ``bytes`` is 8 times the number of records in the
beat.

The guard is the CRC-16 of the block's data on the T10-DIF polynomial 8BB7h,
with an initial value of 0, no reflection and no final XOR. Bytes are taken in
stream order, each byte most significant bit first. ``kh_pi_crc`` applies one
256-bit step in one cycle. Its 16 x 272 XOR matrix is built at elaboration by
a constant function that runs the bit-serial CRC on symbolic inputs, so only
the XOR network is left at run time.

On generation the application tag is the header's ``app_tag``. The reference
tag of block k of the chunk is ``ref_tag`` + k for types 1 and 2, and
``ref_tag`` itself for type 3.

Checks
------

Each block's record is checked once its guard is known. ``prchk`` bit 2
enables the guard check, bit 1 the application tag check and bit 0 the
reference tag check.

* Guard: the record's guard must equal the computed CRC.
* Application tag: ``(record ^ app_tag) & app_mask`` must be zero, so only
  the masked bits are checked.
* Reference tag: for types 1 and 2 the record must hold ``ref_tag`` + k. It is
  not checked for type 3.
* Escape: for types 1 and 2 an application tag of FFFFh turns every check of
  that block off. For type 3 the application tag must be FFFFh and the
  reference tag FFFFFFFFh.

The first failing block of a chunk decides the status, and within a block the
guard comes before the application tag and the application tag before the
reference tag. The chunk's final beat then carries ``err`` = 1, and one
``EvError`` is sent for the chunk's tag with SCT 2h and SC 82h (guard), 83h
(application tag) or 84h (reference tag), DNR clear. Type 0 chunks are never
checked.

Write side
----------

The host stream of a chunk starts beat-aligned, and every block and record
boundary falls on an 8-byte boundary, so the write side works in qwords (four
per beat). For each input beat it finds the lane that holds a record, if any,
from a running qword position within the block. At most one lane of a beat is
a record, because a block is 64 or 512 qwords long. The other lanes are packed
together and appended to ``kh_pi_pack``, which holds up to 8 qwords and hands
out one full data beat whenever it has 4. Records go into an 8-entry record
register file.

The guard is computed on each data beat as it leaves the packer, so it always
sees whole buffer blocks. When a block's last beat leaves, the guard is held
until the block's record has arrived, then the record is checked, or, on
generation, written. After the chunk's last input beat the remaining data is
flushed, and when the last check is done the records go out as 1 or 2 metadata
beats, the last of which carries ``last`` and ``err``.

A chunk whose final input beat has ``err`` = 1 (kh_dmard cut it short on a
cancel) is not checked. Its data is flushed, its metadata beat is always sent
(with ``bytes`` = 0 if no record arrived), and the final beat carries ``err`` =
1, so port 0 frees the slot. No event is sent for it.

Read side
---------

The read side stores the records from the metadata beats, then takes the data
beats, which are always whole and block aligned. The guard is computed on each
input beat. At a block's last beat the four data qwords and, when merging, the
block's record are appended to the packer in the same cycle. When merging, a
512-byte block becomes 65 qwords in the host stream, so the output runs one
beat behind the input every four blocks. The packer absorbs this and the input
is held back for a cycle. The chunk's final host beat may be partial (8 bytes
for a 4104-byte chunk). It carries ``last``, and ``err`` if a check failed,
and it waits until the last block's check is done.

Flow control and timing
-----------------------

Each side ends in a ``kh_skid``, whose input ready is a register, so no
combinational path runs from the downstream ready to the upstream ready.
Every input ready of kh_pi is a function of registers only. Per 4 KiB chunk
with PI, each side spends about four cycles beyond its beats: the header, the
wait for the last check, and the metadata beats (write side) or the record
beats (read side). Chunks without metadata flow at one beat per cycle.

The rate phase of the unit test (``make test``, test ``pi``) sends 40
chunks of eight 512-byte blocks with PI through each side without gaps or
backpressure:

=====  ============================  ============================
PRACT  Write side, beats per cycle   Read side, beats per cycle
=====  ============================  ============================
0      5240 in 5442 (96.3%)          5240 in 5362 (97.7%)
1      5240 in 5362 (97.7%)          5160 in 5322 (97.0%)
=====  ============================  ============================

With PRACT 1 the write side sends two metadata beats more than it takes and
the read side takes two more than it sends, so part of the gap is the format
itself. The test requires at least 90% with PRACT 0.

Events from both sides meet in one output register, alternating when both
wait. A side posts the event of a failed chunk once the chunk's final beat is
ready, and holds that beat until the event has been taken on ``evt_o``. On the
read side the final beat is needed for the last write burst of the chunk in
kh_dmawr, and on the write side it makes port 0 of kh_buf free the slot
instead of handing it to kh_media, so kh_cmdctx takes the PI error before the
command's last done event. An assertion in ``kh_pi_out`` checks the hold.
Note that the side's other chunks wait behind the held beat for as long as
kh_cmdctx's event intake waits.

Reset and clear
---------------

``rst_ni`` and ``clr_i`` return both sides to waiting for a header and drop
the packer contents, the pending guard, the output skid and any pending event.
No input is taken during reset, during ``clr_i`` or in the first cycle after
reset. ``busy_o`` is high while either side is inside a chunk or holds an
output beat or an event.

Tests
-----

``dv/unit/pi/tb_kh_pi.sv`` (test ``pi`` in ``dv/tests.txt``, both builds)
drives both sides at once and checks every output beat and event against a
model in the testbench. The model computes the guard bit by bit, checks itself
against the published check value of the CRC (D0DBh for "123456789"), builds
host streams and buffer streams byte by byte and applies the check rules
above.

==================  ================================================================
Phase               What it checks
==================  ================================================================
formats             512 B and 4 KiB blocks, with and without metadata, PI types 0
                    to 3, PRACT 0 and 1, both directions, good PI
short chunks        chunks of 1 to 8 blocks of 512 bytes
corruptions         one corrupted field per block, types 1 to 3, every PRCHK value
escapes             escape values with bad guards, masked application tags
random rounds       random formats and corruptions, input gaps, backpressure on
                    both outputs and on the event channel, four levels
rate                40 chunks per side and PRACT value, beats per cycle reported
cut streams         write chunks ending early with ``err`` on the final beat
reset in traffic    ``rst_ni`` in mid-chunk, traffic from the first cycle after it
clear in traffic    ``clr_i`` in mid-chunk, then traffic
==================  ================================================================

Records straddle no beat in the dense chunk stream, because records and
blocks start on 8-byte boundaries and a chunk starts beat aligned. Records
that straddle 4 KiB host pages are a matter of kh_dmawr and kh_dmard and are
tested there. In the lean build the same traffic is checked to pass unchanged
and without events.
