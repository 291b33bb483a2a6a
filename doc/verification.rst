Verification
============

The top-level testbench is a C++ Verilator harness around ``kh_nvme``. It plays the host, the PCIe controller,
the flash back end and the firmware, and it takes every expected value from a C++ transaction-level model that is
written from ``doc/interface.rst`` and the NVM Express specifications, never from the RTL. The unit testbenches in
``dv/unit/`` are described in the unit documents. This page covers the top level.

Harness
-------

Each part of the harness works on plain C++ structures of pins. ``dv/top/tests/top_main.cpp`` copies them to and
from the Verilated model, so every model can also be tested on its own.

===================  ==================================  ===============================================================
Part                 Files                               What it does
===================  ==================================  ===============================================================
host driver          ``dv/top/bench/driver.*``           builds the admin and I/O queues in host memory, PRP entries,
                                                         PRP lists (chained, with a nonzero first offset) and SGLs
                                                         (data blocks, bit buckets, chained segments); writes SQ
                                                         entries, rings doorbells, takes completions by phase tag,
                                                         frees SQ slots by SQHD and rings CQ head doorbells after a
                                                         set delay and in batches, or holds them until the test
                                                         releases them
BAR0 master          ``dv/top/bench/ports.*``            AXI4 master with bursts, strobes and W skew after AW; with
                                                         lanes, several issuers of one burst each share the channels
                                                         (FIXED, INCR and WRAP bursts, W gaps), and the master checks
                                                         that W ready is high only for a burst whose AW was accepted in
                                                         an earlier cycle and that B and R hold their payload
host memory          ``dv/top/bench/host_mem.*``         AXI4 slave on the 256-bit master: out of order by ID,
                                                         interleaved read data, random latency (480 cycles nominal),
                                                         random AR, AW, W and R backpressure, SLVERR by address range
                                                         or by chance, a test's choice of delay, late last beat or
                                                         SLVERR on the first beat only for a chosen read, and the
                                                         AXI rule checks listed below
back end             ``dv/top/bench/backend.*``          takes two-beat media requests, waits 1 to 4 µs, moves slot
                                                         data and PI records through the buffer slave at 32 B per cycle
                                                         each way, keeps the media store, returns one status per
                                                         request, injects media errors by LBA or by chance
firmware responder   ``dv/top/bench/firmware.*``         APB4 master that acknowledges enable, shutdown and reset
                                                         events, serves the admin mailbox (queue create and delete
                                                         by the kh_regs queue operations, Identify through a
                                                         firmware slot and a host transfer, Set Features, Abort,
                                                         Asynchronous Event Requests held until a doorbell event),
                                                         completes by tag and pops halt events; a PSLVERR on an
                                                         event read while PM_STATUS shows a drain is repeated at the
                                                         next poll, as the specification allows
MSI-X sink           ``dv/top/bench/irq_check.h``        counts messages per vector and checks them against the
                                                         entries they report
serial stand-in      ``dv/top/bench/fake_nvme.*``        a slow controller that takes one command at a time and keeps
                                                         the rules, used by ``dv_selftest`` and by ``+fake`` to check a
                                                         test or the harness without the RTL
port path check      ``dv/top/bench/comb_paths.*``       flips one input at a time between clock edges, evaluates the
                                                         model without an edge and reports every output that follows
reference model      ``dv/top/model/kh_tlm.*``           entry checks, PRP and SGL walks, chunking, PI insert, strip
                                                         and check (bit-serial CRC-16 T10-DIF), expected host bytes,
                                                         media blocks, media requests and completion status
BAR0 order model     ``dv/top/model/bar_order.*``        the values a BAR0 read may return under the ordering rules of
                                                         the slave, with an FLR clear at an unknown point
===================  ==================================  ===============================================================

The host memory model checks every burst it sees: INCR with 32-byte beats, at most 16 beats, no 4 KiB crossing,
no 512-byte crossing for data reads, AxCACHE and AxPROT zero, WLAST on the last beat only, no strobe below the
start address, valid held and payload stable until the handshake, and no new AR or AW while
``bus_master_en_i`` is low. The back end checks the reserved bits of each request, TLAST on the second beat, at
most 8 chunks of one Read in flight, and OKAY on every buffer access. While ``rst_ni`` is low the bench checks that
every ready and valid output is low, from the first cycle on.

The model starts from random values, and the output of the reset synchronizer may start low, in which case it sees
no falling edge and no unit would be reset before the first clock edge. A chip's asynchronous reset acts on its
level, so ``top_main.cpp`` applies reset before the first edge: with ``dft_test_en_i`` high it lowers ``rst_ni``
through the synchronizer's test bypass, which gives every unit a falling reset edge, and then lowers
``dft_test_en_i`` again with the synchronizer cleared.

The back end can also make buffer accesses of its own (``Backend::probe``), each with the response it must get,
and can write one beat with a partial strobe into a Read slot after the slot's data and before its status. A probe
answered with SLVERR must carry zero read data. A test can set the back-end latency of each request, and the
host memory model reports the last R beat of every burst, which the arbitration test uses.

The BAR0 order model takes every burst that the BAR0 master ends. Writes take effect in the order in which their W
beats are accepted, so a read must return the values of some prefix of that order. The prefix includes every write
whose B came before the read's AR, and no beat accepted after the read's data was first presented. Because the
slave serves one burst at a time, R beats in the order in which they are presented see prefixes that never shrink.
The model gives each R beat the shortest prefix that fits and reports the first beat that no prefix explains. For an
FLR the clear is one more step in the order, and the model tries every place for it from the reset acknowledge to
the rise of ``flr_done_o``. A read in flight at that clear may also return zero.

Invariants
----------

The four invariants are checked in every top-level test by the driver (``Driver::host_read``,
``host_write``, ``host_b``, ``consume`` and ``media_request``).

=====================================  ==========================================================================
Invariant                              How it is observed
=====================================  ==========================================================================
each fetched entry completes exactly   every SQ fetch read must cover rung entries that were not yet fetched; a
once, with its queue, head pointer     completion must name an outstanding (SQ, CID) that was fetched, on the CQ
and command ID                         of that SQ, with SQHD between the entry's own slot + 1 and the tail rung;
                                       SQHD may only pass fetched slots; at the end nothing fetched is left
no completion before the data B        each data write burst is matched to its command by address; the completion
                                       entry of a command is refused while any of its data bursts lacks its B, or
                                       when its AW is not later than the last data B
no buffer slot owned by two commands   two media requests in flight that name one slot are refused; two commands
                                       holding one tag are refused; write data read from a slot is compared with
                                       the model, block by block, and read data with the host bytes
no completion overwrites an entry the  each CQ slot is marked posted when written and released only by an accepted
host has not released                  head doorbell; a write to a posted slot is refused; entries must arrive in
                                       slot order with the phase of their pass
=====================================  ==========================================================================

A Flush request carries no LBA, and a completion carries no tag, so a Flush request cannot be tied to one
command while several Flushes of a namespace are in flight. The driver keeps Flush requests per namespace. A
request is refused when every fetched Flush of its namespace already has one, and a successful Flush completion
must take a request of its namespace whose status has returned. A request that no completion takes is reported at
the end.

The driver also ties every host read burst to its command, from its address: a data read by the command's data
buffer or segments, and a PRP list or SGL segment read by the list entries that the command's walk reads. At the AW
of each completion burst it notes which commands still have a read open, or had one end in that cycle, and when the
burst's entries are known at WLAST, an entry of such a command is refused. This is the rule of doc/interface.rst
that a command completes only after every transfer already issued has finished, applied to reads as the first
invariant applies it to data writes. ``finish`` prints how many entries were checked and how many reads were tied
to no command (SQ fetches are not counted).

The driver also ties every SLVERR that the host memory model gives on a PRP list or SGL read, a data read or a data
write to the command that owns the address. Such a command must complete with Data Transfer Error, or with the
status of another fault that hit it as well (a media error, for example), and never with success.

Running the tests
-----------------

Every top-level test is one line in ``dv/tests.txt``. All lines of one build share one Verilator build of
``kh_nvme``, and the test is picked with ``+test=NAME``. Lean lines add ``-DKH_LEAN_BUILD`` to the C++ build as
well, because the Verilog define does not reach the harness. For example::

    make test TESTS='top_io_basic*'
    python3 dv/run_tests.py --build default 'top_*'

To check a test itself, run its binary with ``+fake``, which puts the serial stand-in in place of ``kh_nvme``.
The stand-in does no firmware windows, resets, power states, PI or CID conflict detection, and it is slow, so the
long tests run into their watchdogs with it.

Each test prints the step it runs, a progress line every 50,000 cycles, a ``MEASURE`` line for every figure it
measures, and ends with ``TEST PASSED`` or ``TEST FAILED``. A test fails on the first 20 errors it prints, on a
watchdog (no completion for 200,000 cycles while commands are outstanding, a step not done within its cycle limit, or 6,000,000 cycles in all) and on any check listed above.
``dv_selftest`` checks the models on their own: the CRC against its published check value (D0DBh for the nine
ASCII digits 1 to 9), the walk cases in ``dv/tests/cases/tlm_walk_cases.txt``, the entry checks, PI and layouts
against hand-computed values, the BAR0 order model against small orders that it must explain or report, and the
host memory and back-end models against small masters and slaves, including violations that are provoked on purpose
and must be reported.

Test plan
---------

Every test below is run by ``make test``. A test that fails is listed in ``doc/known_issues.rst`` with its reason,
and the runner reports it apart.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Test
     - What it checks
     - Covers
   * - ``dv_selftest``
     - models against hand-computed cases and provoked violations
     - harness
   * - ``top_first_cycle``
     - BAR0 and APB accesses in the first cycle after each of three resets, reset values, outputs low in reset and
       idle, clock enables low when idle
     - reset rules
   * - ``top_registers``
     - CAP, VS, CC, AQA, ASQ and ACQ, unlisted registers, BAR0 INCR and FIXED bursts with strobes per 32-bit
       half, the MSI-X table with its masks after reset, entry 129 and the PBA, reset values, read back, strobes,
       read-only and unmapped offsets of windows 2, 5 and 6
     - register rules
   * - ``top_enable``
     - enable, admin queue, Identify with a firmware transfer, Set Features, unknown admin opcode, delete and
       create of an I/O queue pair
     - first steps
   * - ``top_io_basic``
     - Read, Write, Flush, Write Zeroes and Dataset Management by phase tag, write then read back, every entry
       check in its order
     - commands
   * - ``top_queue_wrap``
     - SQ of 5 and CQ of 3 entries wrapping many times, admin ring of 4
     - queue rules
   * - ``top_cq_full_late``
     - CQ of 4 entries full while its head doorbells come 3,000 cycles late, a second queue pair unblocked; the test
       fails unless CQ 1 is seen full and CQ 2 completes while it is
     - DR-6, R2-3
   * - ``top_cq_full_idle``
     - two SQs on a CQ of 4 entries that fills with no head doorbell, four rounds: every ``pm_clk_en_o`` bit low
       within 32 cycles of the last completion B and none rising for 2,000 cycles; the head doorbell raises
       ``pm_clk_en_o[0]`` and the request of each SQ with entries left within 4 cycles of its W handshake
     - targets
   * - ``top_bad_doorbell``
     - doorbells of missing queues, values not below the size, heads outside the posted range; the queues still
       work
     - doorbell errors
   * - ``top_random_prp``
     - random Reads and Writes up to 150 KiB through PRP1, PRP2, lists and chained lists with nonzero offsets,
       512 B and 4 KiB formats, random latency
     - PRP, DR-2, R2-5
   * - ``top_host_ooo``
     - all five commands with out-of-order and interleaved host data, random latency and backpressure on every
       channel, W after AW on BAR0, ``bus_master_en_i`` low for 600 of every 7,000 cycles
     - AXI rules
   * - ``top_media_errors``
     - media codes 01h to 04h and an unknown code mapped to NVMe status, then clean traffic with no slot lost
     - media errors, R2-2
   * - ``top_prp_list_error``
     - SLVERR on the PRP list entry of page 20 of 128 KiB Reads and Writes: each completes with Data Transfer
       Error, then heavy traffic
     - DR-8
   * - ``top_write_fill_slots``
     - 512 KiB Writes that need more than the write-class slots, with slow media
     - DR-3
   * - ``top_qd512``
     - 512 commands in flight over 64 queues under weighted round robin
     - 512 in flight
   * - ``top_sgl``
     - SGL data blocks, bit buckets on Reads and chained segments (default build)
     - SGL
   * - ``top_pi``
     - 512+8 type 1 with PI straddling 4 KiB pages, PRACT 0 and 1, 4096+8 type 2, bad guard on a Write with the
       failing chunk kept from media (default build)
     - PI, DR-8
   * - ``top_abort``
     - Abort of a 512 KiB Read at six points of its life through the abort registers, the Read completing with
       success or Command Abort Requested, and an Abort of a CID not in flight reporting "not aborted"
     - DR-7
   * - ``top_disable``
     - CC.EN to 0 with 400 commands submitted, CSTS.RDY falling after every burst and request ends, AQA kept,
       enable again and traffic
     - CC.EN drain
   * - ``top_flr``
     - FLR in mid-traffic, ``flr_done_o`` handshake, BAR0 and APB access in the first cycle after it, BAR0 and
       MSI-X table cleared, bring-up again
     - FLR
   * - ``top_quiesce``
     - quiesce with traffic and an Asynchronous Event Request held by firmware, doorbells recorded while quiesced,
       resume
     - DR-9
   * - ``top_reset_mid``
     - ``rst_ni`` in mid-traffic, first access after it, bring-up again
     - reset rules
   * - ``top_perf_seq``
     - sequential payload target
     - targets
   * - ``top_perf_rand``
     - random read payload target
     - targets
   * - ``top_idle_power``
     - clock-enable fall and doorbell-to-request targets
     - targets
   * - ``top_doorbell_read_beside``
     - doorbell-to-request target for SQ tail doorbells whose AW comes in the same cycle as the AR of a 4-beat BAR0
       register read or of a single-beat MSI-X table read, after a write burst
     - targets
   * - ``top_msix_write_at_clear``
     - MSI-X message data writes timed at 15 offsets against the reset acknowledge of CC.EN drains, each read back
       after the drain
     - CC.EN drain
   * - ``top_msix_write_at_flr``
     - MSI-X message data writes timed at 15 offsets against the reset acknowledge of FLR drains, each read back
       after the FLR and expected as zero when its W handshake came before the clear or in it (the one cycle in
       which every clock-enable request is high) and as written otherwise
     - FLR drain
   * - ``top_bar_interleave``
     - BAR0 reads and writes from four master lanes at once (FIXED, INCR and WRAP bursts of up to 8 beats, 4-byte
       beats, byte strobes) over the controller registers and eight MSI-X entries, beside I/O traffic whose doorbells
       share the channels; R ready high, then 50%, B ready 60% and 50%, W late after AW and with gaps, then
       single-beat bursts. Every R beat is checked against the BAR0 order model, W ready only for a burst whose AW
       was accepted earlier, and the turn rule: a read waits for at most one write burst, and with R ready high a
       write for at most one read burst
     - BAR0 ordering and turns
   * - ``top_bar_doorbell_busy``
     - 60 single commands, each SQ tail doorbell issued while three lanes keep 16-beat reads of the registers, the
       doorbells and the MSI-X table, shorter table reads and table writes going with R ready 40%; doorbell to
       kh_sqarb request within 4 cycles of the W handshake for every doorbell (probe), reads against the order model;
       the test fails unless 40 doorbells are measured and half of them are presented while another lane's read is
       open
     - targets
   * - ``top_msix_table_disable``
     - MSI-X table reads and writes from four lanes over the entries of vectors 1, 2 and 8 to 15 in ten CC.EN drains,
       from 0 to 60 cycles before the reset acknowledge to 0 to 200 cycles after it; every R beat against the order
       model straight through the clear, the table read back after each drain, and the messages of traffic after the
       enable matched to the table values; the test fails unless some table read and some table write are open at a
       reset acknowledge
     - CC.EN drain
   * - ``top_msix_table_flr``
     - as ``top_msix_table_disable`` in eight FLRs, with the clear placed in the write order between the reset
       acknowledge and ``flr_done_o``: earlier writes lost, reads in flight at the clear zero or explained by the
       order, every entry read back (control dwords not written again read masked), then vector 0, the unmask of
       vectors 1 and 2, the admin queue, and the messages of traffic after the enable matched to the table values
     - FLR
   * - ``top_cq_trickle``
     - SQs 1 to 3 on one CQ of 16 entries, one- and two-block commands 16 deep on each, while the host rings its
       head doorbells one entry at a time 400 or 250 cycles late, then five entries at a time across the wrap. The
       driver's CQ checks apply (slot order, phase of the pass, no write to an unreleased slot), and the CQ never
       holds more than 15 unreleased entries. The test fails unless 20 fetches per round take fewer entries than
       were rung 24 cycles before their AR (so the CQ room cut them short) and some head doorbell moves across the
       wrap
     - CQ full, reserved tail
   * - ``top_sq_refill``
     - 192 fills of exactly 8 entries of one 64-entry SQ, each rung 0 to 95 cycles after the AR of the previous
       fill's fetch, so that the doorbell meets that fetch's last R beat and head update. Every fetch must take 8
       entries, every SQ entry is read exactly once per fill (a second read before the tail passes it again fails
       at once), and there are exactly 192 fetches
     - DR-6, fetch ranges
   * - ``top_ram_first_use``
     - from the random initial state of the runner: one admin entry rung by a FIXED 256-beat doorbell burst of
       SQ 0 from the B of the CC.EN write, one W beat per cycle, so that beats are refused before the admin queues
       exist and the first beat after their creation is accepted; CSTS.RDY is set when the burst ends, the entry
       completes once and PTR_SQ of the admin queue reads head 1, tail 1. Then a CC.EN clear and an FLR, each with
       256-beat doorbell bursts of SQ 1 over four stale entries from before RESET_ACK until the clear is seen (the
       test fails unless beats after the clear are refused), and rst_ni in the cycle after a doorbell of SQ 1 over
       stale entries. Seed 2 runs as ``top_ram_first_use_seed2`` and ``top_ram_first_use_lean_seed2``. After each, SQ 1 is created again on its old rings, PTR_SQ and PTR_CQ
       read zero, no fetch of SQ 1 comes in 3,000 cycles, CLASS_COUNT reads zero, and traffic runs
     - reset rules, first use of tables
   * - ``top_pi_chunk_end``
     - Writes of four chunks on 512+8 and 4096+8 type 1 namespaces with a bad guard on the last sector of chunk 0,
       1, 2 or 3 (PRACT 0, PRCHK guard), with PRP, PRP offset and chained lists. Each completes with End-to-end
       Guard Check Error, no media request names the failing chunk or a later one, and CLASS_COUNT reads zero
       afterwards; then clean PI traffic (default build)
     - PI errors
   * - ``top_doorbell_collide``
     - one-block Reads on SQ 1, and a second doorbell of SQ 1 or of the empty SQ 2 swept from 8 cycles before to 40
       cycles after the last R beat of SQ 1's fetch, so that it meets the head write of the same and of another SQ.
       The doorbell probe must count the doorbells of SQ 2 and some of SQ 1, each at most 4 cycles from its W
       handshake
     - doorbell target
   * - ``top_abort_reuse``
     - one-block Reads and Writes 130 deep on four SQs, so that more than 504 entries are fetched and a freed tag
       is taken again at once. Aborts through ABORT_ID and ABORT_GO are aimed 60 to 139 cycles after the write of
       the target's completion entry, or 0 to 392 cycles after its media status. The target completes once with its
       own status or Command Abort Requested, no other command is aborted, a tag named in ABORT_RESULT is the
       target's, and the result and the target's status agree unless the entry was written before ABORT_GO
     - DR-7, abort
   * - ``top_small_mixed``
     - layout size: 512-byte Reads and Writes of 1 to 16 blocks, then 4096-byte ones of 1 to 4 blocks, 126 deep on
       four SQs with random host latency and interleaved read data; data against the model, CLASS_COUNT and
       INFLIGHT zero at the end
     - layout size
   * - ``top_pointer_view``
     - PTR_SQ and PTR_CQ of SQ 1 read back to back from the firmware window while one-block commands arrive at
       random and the host rings head doorbells 0 to 39 cycles after consuming. A tail or head must be the value in
       effect when the APB transfer starts or one that takes effect before it ends (a doorbell shows in the pointer
       view from the fourth cycle after its W handshake), the SQ head moves forward and never passes the tail, and the reserved CQ tail
       is at or ahead of the entries written by no more than the commands in flight
     - pointer view ordering
   * - ``top_tag_reuse``
     - one-block Reads, Writes and Flushes 32 deep on 16 SQs (512 entries against 504 tags), with fixed host and
       back-end latency so that completions come in bursts; the test fails unless a 64-cycle bin holds 4
       completions, and CLASS_COUNT and INFLIGHT read zero at the end
     - tag reuse
   * - ``top_clear_traffic``
     - a CC.EN clear, then an FLR, each with 192 commands outstanding on four SQs while doorbells and head
       doorbells go on until the drain shows in PM_STATUS or CTRL_STATUS. CTRL_STATUS and PM_STATUS are read back
       to back through the drain (no PSLVERR, the state never goes back), and a BAR0 read of VS and an APB read
       of CTRL_STATUS are issued in the cycle in which the end of the clear is seen: in the cycle in which
       ``flr_done_o`` rises, or for CC.EN when a CTRL_STATUS read shows the state off, which is at most one APB
       read after the state changes. Then CLASS_COUNT and INFLIGHT zero, enable, queues and traffic again
     - reset rules
   * - ``top_msix_agg``
     - aggregation threshold 8 and the aggregation time, then the function mask set for a third of the time with
       every entry still signalled after it clears
     - DR-5, DR-13
   * - ``top_bank_ratio``
     - bank accesses against the payload minimum, on 512-byte blocks and, in the default build, on 512+8 blocks
       with PI
     - DR-11, DR-14
   * - ``top_cover_pi``
     - Writes then Reads of 9 blocks with every PRINFO value on 512+8 namespaces of PI types 1, 2 and 3 and of
       type 0, then application and reference tag mismatches on Reads (default build)
     - PI cover points
   * - ``top_cover_sgl``
     - SGL data pointers in the entry that break the rules (nonzero subtype, bit bucket on a Write, a data block
       shorter than the transfer, a last segment of length 0, a segment length not a multiple of 16), each from reset
       (default build)
     - SGL errors
   * - ``top_cover_sgl_reserved``
     - a Write whose entry holds an SGL descriptor of reserved type 5 (default build)
     - SGL errors
   * - ``top_cover_resets``
     - ``rst_ni``, FLR and CC.EN to 0, each started in the first cycle in which the harness sees the controller
       idle, or with an SQ fetch, a data burst, a media request or a CQ write open, then traffic
     - reset cover points
   * - ``top_cpl_merge6``
     - Flushes complete one at a time while the host holds every CQ write response for 60,000 cycles, until kh_cpl
       has its 16 bursts open, so the completions that follow are staged together: six of them go out in one
       burst, and then eight staged with the CQ tail six entries before the end of the queue go out as six and
       two; the test fails unless each step makes exactly one burst of six entries
     - ``cpl.merge_6``
   * - ``top_cpl_merge8``
     - as ``top_cpl_merge6``, ten entries staged far from the end of the CQ, twice: the test fails unless they go out
       as one burst of eight entries, the limit, and one of two
     - ``cpl.merge_8``
   * - ``top_disable_full``
     - eight Asynchronous Event Requests held by firmware (ADM_STATE all set) and 560 Flush and Write Zeroes
       commands fetched with host AW held off, so none completes and every tag is in use; CC.EN to 0; CSTS.RDY
       polled back to back stays set until the drain reaches its acknowledge state with every media status and host
       burst done; BAR0 and APB answered in the first cycle after RESET_ACK and after CSTS.RDY falls; no AR or AW
       for 6,000 cycles after it falls; enable again and traffic
     - 512 in flight, CC.EN drain
   * - ``top_disable_parked_flush``
     - media request ready held low while 4 Reads and 4 Writes of 32 KiB are fetched, so kh_media's issue queue fills
       with their slot answers and fills, then 4 Flush and 4 Write Zeroes fetched, none of which opens a media
       context (CTX_USE); CC.EN to 0 with request ready released, CSTS.RDY falling within 100 µs with every media
       status and host burst done; enable again, the I/O queues created again and mixed traffic checked against
       the model
     - CC.EN drain with a media job offered
   * - ``top_disable_parked_flush_reads``
     - as ``top_disable_parked_flush`` with 8 Reads and no Write, so only slot answers fill the issue queue
     - CC.EN drain with a media job offered
   * - ``top_flr_parked_flush``
     - the fill of ``top_disable_parked_flush``, then an FLR, ``flr_done_o`` within 100 µs, bring-up again and
       mixed traffic
     - FLR drain with a media job offered
   * - ``top_flr_parked_flush_reads``
     - the fill of ``top_disable_parked_flush_reads``, then the FLR steps of ``top_flr_parked_flush``
     - FLR drain with a media job offered
   * - ``top_disable_reads_inflight``
     - 128 KiB sequential Reads at QD 32 over 4 queues with the back end at 3 to 6 µs, until host write bursts
       are moving, READ_SLOTS is nonzero and at least 8 media requests are open (OUTSTANDING and the back end);
       CC.EN to 0, CSTS.RDY falling within 100 µs, at least one chunk status returned during the drain, every
       media status and host burst done; enable again and traffic
     - CC.EN drain with Reads on the walkers and chunk statuses due
   * - ``top_flr_reads_inflight``
     - the Reads of ``top_disable_reads_inflight``, then an FLR, ``flr_done_o`` within 100 µs, bring-up again and
       traffic
     - FLR drain with Reads on the walkers and chunk statuses due
   * - ``top_disable_reads_cap``
     - the Reads of ``top_disable_reads_inflight`` with the back end at 4 to 8 µs, until READ_SLOTS shows 52, the
       most that kh_media can hold (four walker Reads with 8 chunks and 20 Reads with chunk 0), with a request
       outstanding, then the steps of ``top_disable_reads_inflight``. READ_SLOTS above 52 fails the test. At the
       layout size (``top_disable_reads_cap_small``) it waits instead until CLASS_COUNT shows the read cap of 12
     - CC.EN drain with kh_media at its read slot limit, and at the layout size with the read class at its cap
   * - ``top_flr_reads_cap``
     - the fill of ``top_disable_reads_cap``, then the FLR steps of ``top_flr_reads_inflight``, also at the layout
       size (``top_flr_reads_cap_small``)
     - FLR drain with kh_media at its read slot limit, and at the layout size with the read class at its cap
   * - ``top_tag_fill_mixed``
     - 640 4 KiB Reads and Writes, half each, on eight SQs (SQ 128, CQ 256), rung at once, first with host AW held
       off and then with the back end at 120 us: fetching stops only once more than 504 I/O entries are fetched
       (every I/O tag held), and CTX_USE stays within 24 Reads, 24 others and 32 in all; the hold is then
       released and every command completes with its status and data checked against the model
     - commands in flight, media contexts
   * - ``top_shutdown``
     - normal shutdown (CC.SHN 01b) and abrupt shutdown (10b), each with 80 fetched commands in flight: SHST 01b and
       the shutdown event, SHST held at 01b until firmware writes the shutdown complete bit (normal) or written at
       once (abrupt), SHST 10b in CSTS and CTRL_STATUS, every command completed exactly once, then a controller
       reset and traffic
     - shutdown
   * - ``top_stale_epoch``
     - an admin tag held and a firmware slot owned, then CC.EN to 0 (first round) or an FLR (second round): both
       epochs step by one, CPL_GO, XFER_GO and ABORT_GO with the old epoch set their stale bits, slot free,
       allocation and beat commands with the old epoch are refused as stale, the slot reads FREE, and CPL_GO with
       the new epoch for the released tag is refused as a bad completion
     - epochs
   * - ``top_quiesce_fw``
     - four rounds of quiesce under traffic, alternately by PM_CTRL.QUIESCE and by ``pm_quiesce_req_i``, with an
       Asynchronous Event Request held: no fetched command outstanding at the acknowledge, PM_STATUS quiesced,
       doorbells rung while quiesced seen in PTR_SQ, no fetch and no completion while quiesced, fetching again
       after the release
     - DR-9, quiesce
   * - ``top_dft_test_en``
     - the first BAR0 AR handshake after ``rst_ni`` rises comes earlier with ``dft_test_en_i`` high than without
       (synchronizer bypassed); traffic of all five commands with the test enable high; clock-enable requests
       still low within 32 cycles of the last completion
     - test enable
   * - ``top_sq_fetch_error``
     - SLVERR on an SQ 2 fetch in mid-traffic on three queues: halt event for SQ 2, ``fw_irq_o``, HALT bit 2, no
       SQ 2 fetch for 20,000 cycles while SQ 1 and 3 complete, SQ head left at the first entry not fetched,
       INFLIGHT(2) zero once its fetched commands are done; after RESUME the same slot is fetched again and every
       command completes once
     - fetch SLVERR
   * - ``top_buf_slverr``
     - with Reads and Writes running, back-end reads and writes of a firmware slot, a partial write of it, and
       accesses past the metadata and at the top of the map answer SLVERR with zero read data; 40 partial-strobe
       beats of random data into Read slots between their data and their status answer SLVERR and the Reads still
       return the model's data; ERR_STATUS bit 0 and the window 3 level in FW_IRQ_STATUS; the firmware slot's
       beat 0 unchanged, read back by a beat command while the traffic runs; a free of the firmware slot by a tag
       that does not own it is refused and leaves the slot FW_OWNED, and the owner's free is done
     - buffer slave errors
   * - ``top_delete_sq_parked``
     - with host AW held off, two Reads of SQ 5 and 520 Flushes of SQ 1 to 4 are fetched and none completes, so
       every tag is in use; eight more Reads of SQ 5 are fetched (INFLIGHT(5) reads 10); Delete SQ 5 is taken by
       firmware and AW is released; the delete completes only after all ten SQ 5 commands, no SQ 5 completion or
       data write follows it, then the queue is created again and used
     - R2-1
   * - ``top_sq_recreate_fetch``
     - firmware's INFLIGHT rule broken on purpose: SQ 4 is deleted and created again on a new ring through
       QOP_CMD while its fetch of eight Reads waits 6,000 cycles for host data, and three fresh Reads are rung at
       once; PTR_SQ reads head 0 and tail 3 before the old data returns; the new ring is first fetched at slot 0,
       after the old fetch ends; exactly the three fresh Reads complete, once each, and none of the eight old ones
       (the host driver has dropped them, so their completion or data write would be reported); PTR_SQ head 3 and
       INFLIGHT(4) 0 at the end; 40 commands of traffic on the new queue
     - RG-3
   * - ``top_arb_wrr``
     - 4 urgent, 16 high, 12 medium and 8 low priority SQs kept full of Flushes with one entry per grant, so that
       the other media contexts are the limit and grants follow completions: no weighted grant while an urgent SQ has waited more than 256 cycles after its
       previous fetch's data; then, urgent queues drained, at least 2,400 grants whose class shares must each be
       within 10% of the weight share for HPW 7, MPW 3 and LPW 1 (57.1%, 28.6% and 14.3%)
     - WRR, urgent class
   * - ``top_cmd_rate``
     - command-rate target, 4 KiB Writes, 512-byte Reads and Writes, and 4 KiB Reads
     - targets
   * - ``top_data_errors``
     - SLVERR on 32 bytes in the middle of the data of 16 commands of 32 KiB, on the host reads of Writes and the
       host writes of Reads, with PRP offsets and chained lists: each completes with Data Transfer Error, then 200
       clean commands
     - data SLVERR
   * - ``top_flush_two_sq``
     - a Flush on SQ 1 left unrung while a Flush on SQ 2 completes, then six Flushes on both queues: each Flush
       completes once, after its own media request and status
     - Flush matching
   * - ``top_stale_fill``
     - media requests held, a one-chunk Write aborted while its fill waits, 490 failing entries to cycle the tags,
       then 20 Writes: no chunk of the aborted Write reaches a later command on its tag
     - TR-1, TR-3
   * - ``top_cq_write_error``
     - SLVERR on every CQ 1 write in mid-traffic: the halt event, HALT0, CQ 2 still completing, entries of SQ 1 left
       staged, then CC.EN 1 to 0 (and FLR in a second round) drains and the block works again after enable
     - CQ write SLVERR, drain
   * - ``top_delete_cq_bound``
     - Delete I/O CQ while an SQ is bound to it is refused with Invalid Queue Deletion and the SQ keeps working
     - queue checks
   * - ``top_cq_vector_range``
     - Create I/O CQ with interrupt vector 129 and 255 is refused with Invalid Interrupt Vector
     - queue checks
   * - ``top_msix_mask``
     - per-vector mask, function mask and MSI-X disable: a masked vector sets its PBA bit and sends nothing, and
       sends one message when unmasked
     - MSI-X masks, PBA
   * - ``top_msix_unmask_gated``
     - function mask, then MSI-X disable, with vector 1 pending, lifted once the clock enable of kh_irq is low:
       one message within 1,000 cycles, and one message in all after a PBA read. The cycles from the lift to the
       message are reported.
     - MSI-X masks, clock gating
   * - ``top_reset_storm``
     - six resets at random points of mixed traffic on five SQs (Reads, Writes, Flush, Write Zeroes and DSM over
       2,048 LBAs of every namespace, PI with and without PRACT and SGL in the default build), each one CC.EN to
       0, an FLR, or a normal or abrupt shutdown followed by CC.EN to 0, then enable again (the MSI-X table and
       admin queue programmed again after an FLR) and more traffic. Host latency, backpressure on AR, AW, W, R,
       BAR0 and MSI-X, back-end latency, request, status and buffer readies are drawn again every round, and the
       back end holds its request ready low for 2,000 to 20,000 cycles at random. Checks: CSTS.RDY falls or
       ``flr_done_o`` rises within 200 µs of the request (or of the end of a hold running at it) with every host
       burst and media request done; no AR or AW while disabled; MSI-X vector control masks set after an FLR;
       every command completes once or is lost to the reset; after every drain and at the end, every LBA a Write
       or Write Zeroes touched holds what a successful one wrote (zero data for Write Zeroes, whose PI is not
       compared), or for one without success either the old or the new contents, and no other LBA of the span is
       written; Reads of written LBAs after each reset; no message from a masked vector whose offer started in
       the cycle of its mask's B or later, none for the CQ created with interrupts off, and no new offer while the
       function mask is high; every clock-enable request low at the end and UNIT_BUSY zero. Bus master enable and
       the MSI-X function mask are toggled in some rounds. A drain that does not end prints
       PM_STATUS, UNIT_BUSY, the media window and the slot states
     - resets under traffic, data integrity
   * - ``top_reset_reads``
     - as ``top_reset_storm``, but before each reset new Writes and DSM are held back until none is outstanding,
       so only Reads, Flush and Write Zeroes meet the drain
     - resets under traffic without host fills
   * - ``top_disable_ready_reads``
     - host W held while 4 Reads of 512 KiB run for 60,000 cycles, so Read chunks wait READY in the buffer
       (SLOT_STATE); CC.EN to 0 with W released, CSTS.RDY falling within 200 µs with every host burst and media
       request done, enable again, read-back and traffic with the checks of ``top_reset_storm``
     - CC.EN drain with Read chunks waiting
   * - ``top_abort_storm``
     - the traffic and rates of ``top_reset_storm`` with media errors at 0.3% of requests, four rounds of 30,000
       cycles with an Abort of a random outstanding command every 250 cycles on average (at most four admin
       commands open) and a Delete I/O SQ of a random SQ with commands in flight about every 15,000 cycles, after
       which the SQ is created again. Checks: Abort completes with success; a target reported aborted completes
       with Command Abort Requested, a target reported not aborted with another status; the commands of a deleted
       SQ complete with their own status or Command Aborted due to SQ Deletion before the delete does; entries
       never fetched never complete; every media store belongs to an outstanding Write or Write Zeroes of its
       LBA (also in the reset storms); every other check of ``top_reset_storm`` except the drain
     - abort, SQ deletion, data integrity
   * - ``top_fetch_slots``
     - 16 entries rung on each of 20 SQs with host reads at 3,000 cycles, then an admin command: every fetch takes 8
       entries, 16 fetches open at most and at once, one per SQ, ARIDs 0 to 15 and none shared while open; at
       arbitration burst 4, fetches of 4; with no burst limit, fetches of 4 up to the end of a 20-entry SQ and up to
       the 4 KiB boundary of a 128-entry SQ
     - SQ fetch
   * - ``top_arb_rr``
     - 24 SQs of all four priority classes kept full of Flushes under round robin, burst 1, host reads at 2,000
       cycles so that the fetch slots are the limit: over 960 grants, every SQ within 10% of an equal share
     - RR
   * - ``top_prp_offset_error``
     - a PRP2 second-page pointer, PRP list entry 4 and the last entry after a chained list page, each with a nonzero
       offset, on Reads and Writes: each completes with PRP Offset Invalid and DNR; then 200 clean commands
     - PRP errors
   * - ``top_sgl_list_error``
     - SLVERR on the second descriptor of segment 1, 2 or 3 of 16 KiB Reads and Writes of four chained segments: each
       completes with Data Transfer Error; then clean SGL traffic (default build)
     - SGL segment SLVERR
   * - ``top_list_slverr_late``
     - 32 KiB Writes (PRP1 page aligned, a 7-entry PRP list) whose 2-beat list read answers SLVERR on beat 0 and
       holds beat 1 back 300 cycles while the data reads return after the failed beat, then one whose first data
       read does the same: each completes with Data Transfer Error and DNR clear, and the AW of its completion
       entry comes after the last R beat of every data and list read of the command; then clean PRP list traffic
     - list SLVERR with a late beat
   * - ``top_list_media_error``
     - 40 KiB Reads through a PRP list whose read takes 1,500 cycles, with an unrecovered read error on chunk 1, 2
       or 3 that returns while the list read is out: each completes with Unrecovered Read Error after the last R
       beat of its list read; then clean PRP list traffic
     - media error with a list read out
   * - ``top_sgl_segment_media_error``
     - as ``top_list_media_error``, with the data blocks in a first SGL segment of one 4 KiB data block and a Last
       Segment of nine, whose reads take 1,500 cycles (default build)
     - media error with a segment read out
   * - ``top_list_abort``
     - 40 KiB Reads through a PRP list, each aborted through ABORT_GO 200 cycles after its 2-beat list read is
       issued and while it is out (2,500 cycles): each completes with Command Abort Requested, ABORT_RESULT says
       aborted, and the completion entry's AW follows the last R beat of the list read; then CC.EN to 0 at the
       same point of another such Read, where CSTS.RDY must fall, and only after the last R beat of the list read;
       then clean PRP list traffic
     - abort and drain with a list read out
   * - ``top_pi_errors``
     - on 512+8 type 1 and 4096+8 type 2: PRACT 0 Writes and Reads with every check; a bad guard, application tag
       and reference tag in block 9 (512) or 2 (4096) of three-chunk Writes, the failing chunk kept from media;
       Reads of a block with a bad guard in the media (PRACT 0 and 1), and with a mismatched application and
       reference tag (default build)
     - PI errors
   * - ``top_admin_xfer_error``
     - SLVERR on 32 bytes of the host page of four Identify commands: XFER_EVT shows Data Transfer Error (0004h)
       and the Identify completes with it; then a clean Identify with success in XFER_EVT and its data compared, and
       traffic
     - admin transfer SLVERR
   * - ``top_admin_xfer_slot``
     - vendor command C1h of the firmware model moves 32, 64 and 128 bytes from the host into a firmware slot:
       into a slot the tag does not own XFER_EVT shows Internal Error (0006h) and the command completes with it,
       into its own slot with success; then traffic
     - firmware chunk check order
   * - ``top_admin_xfer_slot_load``
     - 32 one-beat transfers of command C1h into a slot the tag does not own, each started while 4 KiB Reads and
       Writes keep 16 commands in flight on each of two queues: XFER_EVT shows Internal Error (0006h) every time,
       and the kh_nvme assertion on admin done events runs throughout
     - firmware chunk check order under load
   * - ``top_build_options``
     - a 512+8 PI format taken in the default build and refused in the lean build (OP_STATUS bit 6, old format
       kept), a PI type without metadata refused in both; Reads and Writes on that namespace, SGL data blocks, PRACT
       alone and PRCHK on a namespace without PI, with the status of each build
     - lean build
   * - ``top_cq_full_sleep``
     - 60 commands rung at once on SQ 1, whose CQ has 8 entries, with every head doorbell held, so that the CQ fills
       while the SQ still holds entries, eight times over. Each time every ``pm_clk_en_o`` bit must be low within 32
       cycles of the B of the last completion entry and stay low through a hold of 3,000 cycles, and the one head
       doorbell that then frees the CQ must raise ``pm_clk_en_o[0]`` within 4 cycles of its W handshake, after which
       fetching resumes. Firmware answers its interrupt only
     - clock-enable target with a full CQ
   * - ``top_sgl_list_stall``
     - rounds of three 4 KiB PRP commands, one on each of SQ 2 to 4, timed from the W handshake of the doorbell to
       the completion, first alone and then while SQ 1 always holds a 16 KiB SGL command of one 64-byte data block
       per segment, so that every data block needs its own list read; Reads, then Writes. The mean and the worst
       latency beside the SGL walk must each stay less than one host read latency above the same figure alone (default
       build)
     - walkers beside a list read
   * - ``top_abort_tag_return``
     - 4 KiB Writes 40 deep on 16 SQs (640 entries against 504 tags), one entry per fetch, with the readiness of
       ``top_perf_seq``; after warm-up, 60 aborts, one every 200 to 500 cycles, each of a Write whose data reads have
       started. Each target completes once with Command Abort Requested or its own status, as ABORT_RESULT says, and
       after the B of its completion entry the commands in flight must come back to full depth while the traffic
       goes on (see the choices below)
     - tag return after an abort
   * - ``top_comb_paths``
     - 3,000 cycles of Reads, Writes and Flushes on two queues, admin commands with and without data, BAR0 reads and
       MSI-X table writes, media errors, MSI-X messages, bus master enable and function mask toggles, and
       backpressure on every port. In every cycle each handshake input, ``bus_master_en_i``, ``msix_enable_i``,
       ``msix_func_mask_i``, ``pm_quiesce_req_i``, ``flr_req_i`` and ``dft_test_en_i`` (the last two from low only)
       and one bit of each payload input is flipped alone and the model evaluated without a clock edge. The bit of
       each payload input moves on by one every cycle, so every bit of every payload input is flipped at least 11
       times. Any output that changes is a combinational path and fails the test, except the paths that the port
       rules allow (see the choices below). The input is then restored and every output must return. Each handshake
       input must have been seen at both values, every payload bit must have been flipped and every offer of the
       block must have waited in some cycle, and the states of each handshake are printed
     - no path from an input to an output
   * - ``top_cpl_after_reads``
     - a Read and a Write of 40 KiB whose first PRP list read (2 beats) gets SLVERR on beat 0 while beat 1 is held
       300 cycles, a Read of 64 KiB whose list reads take 1,500 cycles and whose chunk 1 fails with an unrecovered
       read error while a list read is open, and a Write of 64 KiB whose list reads take 1,500 cycles and whose
       first page gets a data read SLVERR while a list read is open. Each must complete with its error, and its
       completion AW must come after the last beat of every list read of the command
     - completion after every transfer of an erroneous command
   * - ``top_quiesce_random``
     - Reads, Writes and Flushes on four SQs (two of them on 16-entry CQs), admin commands, and 16 quiesce
       requests. Fourteen are random, by the port, by PM_CTRL or by both overlapping, and some of them are lowered
       before the acknowledge. SQ doorbells ring at random offsets within 24 cycles of each request edge, and the
       head doorbells of the small CQs are held back at random. In the other two, the head doorbells of CQ 1 (then
       CQ 2) are held and its SQ is kept at 20 outstanding commands until the host sees 15 entries written and
       not released. Only then is the request raised (by the port for CQ 1, by PM_CTRL for CQ 2), and the CQ must
       still be full at the acknowledge. Its head doorbells are released while quiesced. The acknowledge may rise
       only while a request is high (or was in the cycle before), and then with no fetched I/O command outstanding,
       no host read, data write or I/O completion write open and the back end idle. It may fall only when the
       requests are low. While it is high no host AR, data AW, I/O completion AW or media request is taken. Every
       command completes within 200,000 cycles of the last quiesce, and an acknowledge must be seen with a full CQ
     - quiesce rules under random traffic
   * - ``top_quiesce_wake``
     - with the clocks stopped between cases and firmware answering its interrupt only, both through
       ``pm_quiesce_req_i`` and through PM_CTRL.QUIESCE: three entries rung on SQ 1 while quiesced, one entry rung
       0 to 11 cycles before the request rises (0 to 12 cycles before the handshake of the PM_CTRL write), and a CQ
       head doorbell while quiesced that frees CQ 2 (three usable entries) with SQ 2 asleep on it. Nothing is
       fetched while quiesced and the clock enable of kh_sqarb is low 200 cycles into the quiesce. After the request
       falls, the first fetch must come within 32 cycles and every command must complete, as the reference model
       predicts, within 3,000 cycles. The doorbell to request target is checked on every doorbell that the probe
       counts
     - resume after a quiesce
   * - ``top_admin_pass``
     - 520 one-block Reads on four SQs with every media status held, so that 504 I/O tags are held and 16 fetched
       entries wait. A Get Features must then raise ``fw_irq_o`` within 32 cycles of the last R beat of its fetch, and
       its mailbox words must match the entry. After the Reads complete, 11 Get Features are left unanswered in the
       mailbox (8) and in the SQ (3, which must not be fetched while no admin tag is free), and 16 Reads must complete within 60,000 cycles without any
       admin command moving. The test answers every admin command through window 1 and checks its completion
     - each kind passing the other on its way to a tag
   * - ``top_admin_burst``
     - Eight Get Features on one doorbell with every admin tag free (INFLIGHT(0) read as 0 first). A read of MBOX_STATUS issued 32 cycles after
       the last R beat of their fetch must find all eight in the mailbox
     - admin entries of one fetch reaching the mailbox
   * - ``top_admin_wait_idle``
     - Ten Get Features, of which 8 are left in the mailbox and 2 must stay in the SQ while no admin tag is free.
       About 570 cycles after the last fetch, ``pm_clk_en_o`` must stay low for kh_sqarb and kh_cmdctx over 32 cycles, and ``pm_quiesce_ack_o``
       must rise within 5,000 cycles of ``pm_quiesce_req_i``. The test then answers every admin command
     - idle and quiesce with admin work held by firmware

Every top-level test except ``top_sgl``, ``top_pi``, ``top_sgl_short``, ``top_sgl_walk_latency``,
``top_sgl_list_stall``, ``top_sgl_walk_latency_64``, ``top_sgl_list_error``, ``top_sgl_segment_media_error``,
``top_pi_errors`` and the ``top_cover_pi`` and ``top_cover_sgl`` tests also runs in the lean
build as ``top_NAME_lean``. The random tests ``top_random_prp``, ``top_qd512``, ``top_sgl``, ``top_pi`` and
``top_media_errors`` and ``top_perf_seq`` also run on seeds 2 and 3 as ``top_NAME_seed2`` and ``top_NAME_seed3`` (``top_NAME_lean_seed2``
and ``top_NAME_lean_seed3`` in the lean build). ``top_reset_storm``, ``top_reset_reads`` and ``top_abort_storm`` run
on seeds 1 to 3 in both builds and stop at 1,500,000 cycles in all. The harness takes its seed from
``+verilator+seed``, which the runner sets from the ``seed=`` column, and prints it on its first line.

``make test`` runs the first seed of every random test, and every directed test. The further seeds (every
``top_NAME_seed2`` and ``top_NAME_seed3``, in both builds, and ``top_io_basic_small_seed2``) are listed in
``dv/regress.txt`` and run by ``make regress``, outside CI, except those of ``top_media_errors``, which stay in
``make test`` because the media error cover points of both builds are hit only on them, and those of
``top_perf_seq``, because the sequential payload target is judged on seeds 1 to 3. ``make regress`` on this RTL
ran all 29 rows of the table, and all 29 passed. No test is in both tables, which the runner checks each
time it reads either one. A release must pass ``make regress`` as well as ``make test``.

Eight rows run at the layout size of ``make pnr`` (``KH_SMALL_BUILD``, doc/synthesis.rst) as ``top_NAME_small``:
``io_basic`` with seeds 1 and 2 (the second as ``top_io_basic_small_seed2``), ``cover_resets``, ``abort``, ``pi``,
``sgl``, ``disable_reads_cap`` and ``flr_reads_cap``. ``top_small_mixed`` runs at the layout size only. ``top_pi_chunk_end`` runs in the default build only,
and the other tests of the storage rows above also run in the lean build.

Feature matrix
--------------

Each feature of the requirements is checked at the top level by the tests below, in the builds named. A feature that
the lean build leaves out runs in the default build only, and the lean build's refusals of it are checked by
``top_build_options``. The four invariants are checked by the driver in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Feature
     - Tests
     - Builds
   * - Read, Write, Flush, Write Zeroes, Dataset Management
     - ``top_io_basic``, ``top_host_ooo``, ``top_flush_two_sq``
     - default, lean
   * - admin mailbox, queue create and delete, Identify transfer
     - ``top_enable``, ``top_delete_cq_bound``, ``top_cq_vector_range``, ``top_stale_epoch``
     - default, lean
   * - PRP1, PRP2, lists, chained lists with a nonzero first offset
     - ``top_random_prp``, ``top_io_basic``
     - default, lean
   * - PRP entry after PRP1 with a nonzero offset
     - ``top_prp_offset_error``
     - default, lean
   * - SGL data block, segment, last segment, bit bucket
     - ``top_sgl``, ``top_sgl_short``, ``top_cover_sgl``, ``top_sgl_list_stall``
     - default
   * - PI insert, strip and check, 512 B and 4 KiB, PI straddling a 4 KiB page
     - ``top_pi``, ``top_cover_pi``, ``top_pi_errors``
     - default
   * - guard, application tag and reference tag errors, Reads and Writes
     - ``top_pi_errors``, ``top_pi``, ``top_cover_pi``
     - default
   * - SGL, metadata formats and PRINFO refused
     - ``top_build_options``, ``top_io_basic``
     - lean
   * - round robin
     - ``top_arb_rr``
     - default, lean
   * - weighted round robin with the urgent class
     - ``top_arb_wrr``
     - default, lean
   * - 8 entries per fetch, arbitration burst, 16 fetches open
     - ``top_fetch_slots``
     - default, lean
   * - admin entries beside I/O entries that wait for tags, and the reverse
     - ``top_admin_pass``, ``sqarb``, ``cmdctx_tags``
     - default, lean
   * - abort by ID
     - ``top_abort``, ``top_abort_storm``, ``top_stale_fill``, ``top_abort_tag_return``
     - default, lean
   * - completion after every list, segment and data read of a failed or aborted command
     - ``top_list_slverr_late``, ``top_list_media_error``, ``top_list_abort``, ``top_sgl_segment_media_error``
       (default build only)
     - default, lean
   * - CQ full with late head doorbells
     - ``top_cq_full_late``
     - default, lean
   * - CQ full with no head doorbell, clocks off
     - ``top_cq_full_idle``, ``sqarb_cq_sleep``
     - default, lean
   * - completion merging
     - ``top_cpl_merge6``, ``top_cpl_merge8``
     - default, lean
   * - MSI-X table, masks and PBA
     - ``top_registers``, ``top_msix_mask``
     - default, lean
   * - aggregation threshold and time
     - ``top_msix_agg``
     - default, lean
   * - quiesce and resume
     - ``top_quiesce``, ``top_quiesce_fw``, ``top_quiesce_random``, ``top_quiesce_wake``
     - default, lean
   * - controller disable with 512 in flight
     - ``top_disable_full``, ``top_disable``
     - default, lean
   * - FLR, shutdown
     - ``top_flr``, ``top_flr_parked_flush``, ``top_flr_reads_inflight``, ``top_shutdown``
     - default, lean
   * - ``rst_ni``, FLR and CC.EN alone in mid-traffic, access in the first cycle after each
     - ``top_reset_mid``, ``top_first_cycle``, ``top_flr``, ``top_disable_full``, ``top_cover_resets``,
       ``top_reset_storm``
     - default, lean
   * - invalid doorbell writes
     - ``top_bad_doorbell``
     - default, lean
   * - SLVERR on SQ fetch, PRP list, data read, data write, CQ write and the buffer slave
     - ``top_sq_fetch_error``, ``top_prp_list_error``, ``top_data_errors``, ``top_cq_write_error``,
       ``top_buf_slverr``, ``top_cpl_after_reads``
     - default, lean
   * - SLVERR on an SGL segment read
     - ``top_sgl_list_error``
     - default
   * - SLVERR on the host write of an admin transfer
     - ``top_admin_xfer_error``
     - default, lean
   * - failed slot check of a short firmware transfer into a slot
     - ``top_admin_xfer_slot``, ``top_admin_xfer_slot_load``
     - default, lean
   * - media errors
     - ``top_media_errors``
     - default, lean
   * - clock-enable fall, doorbell to request, test enable
     - ``top_idle_power``, ``top_first_cycle``, ``top_dft_test_en``, ``top_cq_full_sleep``
     - default, lean
   * - payload, bank access, command rate and MSI-X targets
     - ``top_perf_seq``, ``top_perf_rand``, ``top_bank_ratio``, ``top_cmd_rate``, ``top_msix_agg`` (the first
       and fourth miss, doc/known_issues.rst)
     - default, lean

Completion merging is checked for exact burst sizes only where entries are staged behind held bursts
(``top_cpl_merge6`` and ``top_cpl_merge8``). Under traffic the burst sizes are cover points.

Cover points
------------

The harness samples the cover points below at the ports of ``kh_nvme`` in every top-level test
(``dv/top/bench/cover.cpp``) and stores each bin as a Verilator user coverage point, so ``make coverage`` merges it
with the RTL coverage of the same run. Every bin must be hit in each build that it names. Completion statuses are
read from the entries on the host bus, and SGL descriptors and PRINFO from the entries and segments that the
controller reads. A reset bin is hit by each phase that is in progress when the reset starts, so one reset can hit
several bins.

================================  ============  ======================================================================
Bin                               Builds        Hit by
================================  ============  ======================================================================
``queue.sq_wrap``                 default,lean  an SQ tail doorbell below the tail rung before it
``queue.sq_full``                 default,lean  an SQ tail doorbell that leaves one free slot, so the SQ is full
``queue.cq_wrap``                 default,lean  a completion entry written with phase tag 0, on the second pass of its
                                                CQ
``queue.cq_full``                 default,lean  the B of a CQ burst after which every slot but one is posted and not
                                                released
``queue.fetch_1``                 default,lean  an SQ fetch of one entry
``queue.fetch_8``                 default,lean  an SQ fetch of eight entries
``error.invalid_opcode``          default,lean  a completion entry with status Invalid Command Opcode
``error.invalid_field``           default,lean  a completion entry with status Invalid Field in Command
``error.cid_conflict``            default,lean  a completion entry with status Command ID Conflict
``error.data_transfer``           default,lean  a completion entry with status Data Transfer Error
``error.internal``                default,lean  a completion entry with status Internal Error (unknown media code)
``error.abort_requested``         default,lean  a completion entry with status Command Abort Requested
``error.invalid_namespace``       default,lean  a completion entry with status Invalid Namespace or Format
``error.prp_offset``              default,lean  a completion entry with status PRP Offset Invalid
``error.lba_range``               default,lean  a completion entry with status LBA Out of Range
``error.write_fault``             default,lean  a completion entry with status Write Fault
``error.unrecovered_read``        default,lean  a completion entry with status Unrecovered Read Error
``error.access_denied``           default,lean  a completion entry with status Access Denied
``error.deallocated``             default,lean  a completion entry with status Deallocated or Unwritten Logical Block
``error.sgl_segment``             default       a completion entry with status SGL Segment Descriptor Invalid
``error.sgl_length``              default       a completion entry with status SGL Data Block Length Invalid
``error.sgl_type``                default       a completion entry with status SGL Descriptor Type Invalid
``error.guard``                   default       a completion entry with status End-to-end Guard Check Error
``error.apptag``                  default       a completion entry with status End-to-end Application Tag Check Error
``error.reftag``                  default       a completion entry with status End-to-end Reference Tag Check Error
``error.fetch_slverr``            default,lean  SLVERR on the R channel of an SQ fetch
``error.list_read_slverr``        default,lean  SLVERR on the R channel of a PRP list or SGL segment read
``error.data_read_slverr``        default,lean  SLVERR on the R channel of a data read
``error.data_write_slverr``       default,lean  SLVERR on the B channel of a data write
``error.cq_write_slverr``         default,lean  SLVERR on the B channel of a CQ write
``error.doorbell``                default,lean  a doorbell write to a queue that does not exist, or with a value not
                                                below the queue size
``reset.rst.idle``                default,lean  ``rst_ni`` falls with no command outstanding and no transfer open
``reset.rst.fetch``               default,lean  ``rst_ni`` falls while an SQ fetch is open
``reset.rst.data``                default,lean  ``rst_ni`` falls while a data or list burst is open
``reset.rst.media``               default,lean  ``rst_ni`` falls while a media request waits for its status
``reset.rst.completion``          default,lean  ``rst_ni`` falls while a CQ write waits for its B
``reset.flr.idle``                default,lean  ``flr_req_i`` rises with no command outstanding and no transfer open
``reset.flr.fetch``               default,lean  ``flr_req_i`` rises while an SQ fetch is open
``reset.flr.data``                default,lean  ``flr_req_i`` rises while a data or list burst is open
``reset.flr.media``               default,lean  ``flr_req_i`` rises while a media request waits for its status
``reset.flr.completion``          default,lean  ``flr_req_i`` rises while a CQ write waits for its B
``reset.disable.idle``            default,lean  CC.EN is written from 1 to 0 with no command outstanding and no
                                                transfer open
``reset.disable.fetch``           default,lean  CC.EN is written from 1 to 0 while an SQ fetch is open
``reset.disable.data``            default,lean  CC.EN is written from 1 to 0 while a data or list burst is open
``reset.disable.media``           default,lean  CC.EN is written from 1 to 0 while a media request waits for its
                                                status
``reset.disable.completion``      default,lean  CC.EN is written from 1 to 0 while a CQ write waits for its B
``cpl.merge_1``                   default,lean  a CQ burst that carries 1 entry
``cpl.merge_2``                   default,lean  a CQ burst that carries 2 entries
``cpl.merge_3``                   default,lean  a CQ burst that carries 3 entries
``cpl.merge_4``                   default,lean  a CQ burst that carries 4 entries
``cpl.merge_5``                   default,lean  a CQ burst that carries 5 entries
``cpl.merge_6``                   default,lean  a CQ burst that carries 6 entries
``cpl.merge_7``                   default,lean  a CQ burst that carries 7 entries
``cpl.merge_8``                   default,lean  a CQ burst that carries 8 entries
``irq.threshold``                 default,lean  an MSI-X message of an aggregating vector with at least the threshold
                                                of entries waiting
``irq.time``                      default,lean  an MSI-X message of an aggregating vector with fewer entries waiting,
                                                sent by its timer
``sgl.data_block``                default       an SGL Data Block descriptor in a fetched entry or in a segment that
                                                the controller reads
``sgl.bit_bucket``                default       an SGL Bit Bucket descriptor in a fetched entry or in a segment that
                                                the controller reads
``sgl.segment``                   default       an SGL Segment descriptor in a fetched entry or in a segment that the
                                                controller reads
``sgl.last_segment``              default       an SGL Last Segment descriptor in a fetched entry or in a segment that
                                                the controller reads
``pi.type{1,2,3}.prinfo_{0..f}``  default       a Read or Write on a namespace of each PI type with each PRINFO value
                                                (48 bins)
``pi.none.prchk``                 default       a Read or Write with a PRCHK bit on a namespace without PI
``pi.none.pract``                 default       a Read or Write with PRACT alone on a namespace without PI
================================  ============  ======================================================================

Targets
-------

Every figure is printed on a ``MEASURE`` line by the test named here, and the test fails when the figure misses
its target. You run each of them with ``make test TESTS=NAME``, for example ``make test TESTS=top_perf_seq``.

==========================  ======================  ==================================================================
Target                      Test                    What is measured
==========================  ======================  ==================================================================
90% sequential payload      ``top_perf_seq``        128 KiB commands, QD 32 over 4 queues, host latency 480 cycles,
                                                    back end 1 to 4 µs, random AR, AW (90%), W (95%) and R (95%)
                                                    readiness; after 10,000 cycles of warm-up, payload beats over the
                                                    20,000 window cycles less those in which the host model held the
                                                    channel back (W ready low by its draw for Reads, a due R beat
                                                    withheld by its draw for Writes)
85% random read payload     ``top_perf_rand``       4 KiB Reads, QD 128 over 16 queues, same measure on W
bank accesses at 1.05x      ``top_bank_ratio``      BANK_SEL + META_SEL from the kh_buf window against two accesses
                                                    per payload beat, 2 x (PAYLOAD_WR + PAYLOAD_RD)
clock enables low in 32     ``top_idle_power``      cycles from the B of the last completion entry to the cycle in
                                                    which every ``pm_clk_en_o`` bit is low, over 30 single commands,
                                                    with firmware answering its interrupt only
doorbell to request in 4    ``top_idle_power``      cycles from the W handshake of an SQ tail doorbell that finds its
                                                    SQ empty to kh_sqarb's request bit for that SQ, read by a probe in
                                                    kh_nvme; doorbells that a mask holds off are counted apart
clock enables low in 32,    ``top_cq_full_idle``    as ``top_idle_power``, with CQ 1 full and its head doorbell held,
CQ full                                             and no bit of ``pm_clk_en_o`` rising in the next 2,000 cycles
CQ doorbell to request      ``top_cq_full_idle``    cycles from the W handshake of the CQ head doorbell to kh_sqarb's
in 4                                                request bit of each SQ that waits for room, read by a probe of
                                                    the request bits of SQs 0 to 63
MSI-X at threshold 8        ``top_msix_agg``        per vector, messages at most one per eight entries; every entry
                                                    reported within the aggregation time from the AW of its burst
one command per 128 cycles  ``top_cmd_rate``        host latency 480 cycles with the readiness of ``top_perf_seq``,
                                                    QD 128 over 16 queues; after 10,000 cycles of warm-up, the
                                                    window's cycles divided by the completions in the 20,000-cycle
                                                    window. For 4 KiB Writes the cycles in which the host model held a
                                                    due R beat back are subtracted first, and for 4 KiB Reads the
                                                    cycles in which its W ready draw was low. For 512-byte Reads and
                                                    Writes every cycle counts.
clock enables low in 32     ``top_cq_full_sleep``   cycles from the B of the last completion entry of a full CQ whose
with a full CQ                                      SQ still holds entries to the cycle from which every
                                                    ``pm_clk_en_o`` bit stays low to the end of a 3,000-cycle hold
==========================  ======================  ==================================================================

The figures of the requirement targets are given in README.rst, "Measured results". ``top_arb_wrr`` measures
grant shares equal, to one decimal, to the weight shares for HPW 7, MPW 3 and LPW 1 (57.1%, 28.6% and 14.3%) in both
builds. These are not requirement targets, and the test accepts 10% of each share either way.

The rows below were first measured with ``python3 dv/run_tests.py NAME`` on seed 1, in both builds where the test
runs in both, on RTL before the fixes that they check, where each of them failed. The last column gives the
figures of the same command on this RTL.

=========================================  ====================  ==============  ====================================
Figure (default build, lean build)         Before                Target          This release
=========================================  ====================  ==============  ====================================
PRP Read latency beside the SGL walk,      +32,055               below +480      -4 (``top_sgl_list_stall``)
mean growth in cycles
PRP Write latency beside the SGL walk,     +22,679               below +480      -30 (``top_sgl_list_stall``)
mean growth in cycles
worst return to full depth after an        20,028 and 20,533     none given      35 and 34, 60 of 60 aborts
aborted Write, in cycles                                                         (``top_abort_tag_return``)
=========================================  ====================  ==============  ====================================

``top_cq_full_sleep`` failed on that RTL in the same way (the request of kh_sqarb stayed high in every hold). With
the sleep of kh_sqarb on a full CQ it passes in both builds (``python3 dv/run_tests.py``, seed 1): every clock-enable
request is low 15 cycles after the last entry's B in 8 of 8 rounds, and ``pm_clk_en_o[0]`` rises 2 cycles after the
W handshake of the head doorbell.

In ``top_abort_tag_return`` on the RTL before the counted fence, the level came back to full depth within 20 cycles
of every completion B without an abort, and after the B of an aborted Write only after thousands of cycles (mean
7,959 and 8,050 cycles), or not at all while traffic ran (1 of 60 aborts in the default build, 36 of 60 in the lean
build).

``top_disable_full`` fills the tag pool with Flush and Write Zeroes, whose completions wait for the held-off AW.
``top_tag_fill_mixed`` fills it with Reads and Writes, which also hold media contexts and walkers. Because the block
then takes every entry it has a tag for, ``top_arb_wrr`` (320 Flushes outstanding, fewer than the tags) measures the
class order that kh_cmdctx applies to commands waiting for a media context, not the order of fetch alone.

Note that the doorbell measure sees the clock-enable request, not the arbiter's registered request vector inside
kh_sqarb, which is not visible at the ports.

A concurrent assertion in kh_nvme checks the doorbell target in every top-level test. A W handshake of an SQ
tail doorbell that makes an empty SQ non-empty must raise kh_sqarb's request for that SQ within 4 cycles, counted
from the handshake at the port, so the wait of the beat in the BAR0 intake of kh_regs counts against them, unless
fetch is stopped (quiesce, drain or disable), a clear runs, or the SQ is disabled, halted, has a fetch in flight or
waits for CQ credit, or it is the admin SQ and every admin tag is taken by an admin entry in flight. ``top_idle_power`` also still prints the older measure, from the doorbell to the rise of
``pm_clk_en_o[0]``.

A second assertion of the probes checks in every top-level test that kh_sqarb is clocked in the cycle after any cycle in which fetch
is allowed and an SQ has entries while it is enabled, not halted, not asleep and without a fetch in flight, however
long fetch was stopped before.

Idle cycle breakdown
--------------------

The performance tests print, after each ``MEASURE`` line, where the idle cycles of the measured channel went
(``BREAKDOWN`` lines). Probes at the end of kh_nvme give every cycle exactly one cause per channel, by a fixed
priority from the host pins inward. An idle W cycle takes the W cause of the same cycle. An idle R cycle takes
the AR cause of the cycle one host latency earlier, because that is the last AR that could have filled it, so
this mapping needs a fixed host read latency. The causes, with an ``other`` line, must add up to the idle
cycles, or the test fails. The first ``BREAKDOWN`` line gives the payload and idle shares of the open cycles, one
line per cause gives its cycles and share, and the last line names the largest cause. ``top_perf_seq`` runs in
``make test`` with seeds 1, 2 and 3 in both builds (``top_perf_seq``, ``top_perf_seq_seed2``,
``top_perf_seq_seed3`` and their ``_lean`` forms). ``top_cmd_rate`` prints them for its two 4 KiB passes, the R
channel for the Writes and the W channel for the Reads.

=========  ====================================================================================================
Channel    Causes, in priority order
=========  ====================================================================================================
R (AR)     host AR backpressure; AR multiplexer; burst issued but AR queue not yet valid; no read tag, split by
           the drain (held by kh_pi or kh_buf port 0, waiting for the burst at its head, or moving); kh_dmard
           intake full; segment in transit; walker waiting on a PRP list read; no Write command on a walker;
           segment channel locked to another walker; walker busy; and R backpressure from the design
W          W waiting for its AW; W multiplexer; no write burst index; AW queue full; planner; kh_dmawr intake
           full; segment in transit; no ready chunk from kh_media; walker waiting on a PRP list read; no Read
           command on a walker; walker busy; kh_pi read pipeline; kh_buf port 1 chunk read not taken; kh_buf
           port 1 data not back; realignment bubble
=========  ====================================================================================================

Coverage figures
----------------

The figures below were counted by ``dv/coverage.py`` (the script of ``make coverage``), with its rules and
exclusions, from the coverage files of one ``make test`` of ``.ci/run`` on a clean clone: 111 runs in the default
build and 80 in the lean build. The test at the layout size that stops in its first cycle wrote no coverage file,
and the listed failing tests are counted. The target is 90% of the lines and of the branches of each unit in each
build.

================  ==========  ==========  ==========  ==========
Unit              Lines       Branches    Lines       Branches
                  (default)   (default)   (lean)      (lean)
================  ==========  ==========  ==========  ==========
``rtl/``          100.0%      100.0%      100.0%      100.0%
``rtl/buf/``      98.9%       98.1%       98.9%       96.8%
``rtl/cmdctx/``   98.6%       97.3%       98.6%       97.0%
``rtl/common/``   100.0%      100.0%      100.0%      100.0%
``rtl/cpl/``      100.0%      100.0%      100.0%      100.0%
``rtl/dmard/``    100.0%      100.0%      100.0%      100.0%
``rtl/dmawr/``    98.6%       99.3%       98.6%       99.3%
``rtl/irq/``      98.4%       96.5%       98.4%       96.5%
``rtl/media/``    100.0%      97.9%       100.0%      98.3%
``rtl/pi/``       100.0%      99.4%       100.0%      100.0%
``rtl/pm/``       100.0%      100.0%      100.0%      100.0%
``rtl/ptrwalk/``  99.1%       98.4%       97.3%       91.2%
``rtl/regs/``     97.4%       98.5%       97.4%       98.5%
``rtl/sqarb/``    100.0%      97.1%       100.0%      97.1%
total             99.2%       98.4%       99.0%       97.5%
================  ==========  ==========  ==========  ==========

Every unit meets 90% of its lines and branches in both builds. The lean build's lowest unit is ``rtl/ptrwalk/``,
whose SGL logic is elaborated but tied off there, at 91.2% of its branches, and the other units of the lean build
are above that. Every cover point of the test plan was hit, 110 bins in the default build and 50 in the lean build,
with ``cpl.merge_6`` hit 4 times in each (``top_cpl_merge6``).

Choices where the specification is silent
-----------------------------------------

The model and the harness make these choices. Each is a question for the specification.

* No escape values are generated by the driver (the model follows the escape rule of doc/units/kh_pi.rst).
* "PRINFO not allowed by the namespace format" is read as in doc/units/kh_cmdctx.rst: a PRCHK bit on a
  namespace without PI is refused with Invalid Field, PRACT alone is ignored there, and the lean build refuses
  any PRINFO bit.
* The entry checks are reported in the order of ``doc/interface.rst``, and a Flush with NSID FFFFFFFFh is refused
  with Invalid Namespace or Format, as that document says.
* MDTS limits Read and Write by their host stream bytes (metadata included when it is carried) and does not limit
  Write Zeroes or Dataset Management.
* Flush and Write Zeroes and Dataset Management requests carry the last flag. The LBA and block count of a Dataset Management request are not checked.
* A bit bucket in a Write is completed with SGL Descriptor Type Invalid, and a data block with a nonzero subtype
  likewise. SGL descriptors that describe more than the transfer are allowed.
* With 8 bytes of metadata and PI type 0, the metadata is kept in the slot metadata like a PI record.
* DNR is checked on entry-check failures (set) and on success (clear) only.
* A shutdown is requested only after every rung entry has been fetched, because the specification does not say
  whether fetching goes on after CC.SHN. ``top_shutdown`` starts its second round from ``rst_ni``, because it
  does not say what a controller reset does to CSTS.SHST either.
* CAP.TO is 20, so the specification allows 10 s for CSTS.RDY to fall, which no simulation reaches.
  ``top_disable_parked_flush``, ``top_flr_parked_flush`` and their ``_reads`` forms require the drain to end
  within 100 µs instead, because it waits only for the one media request already offered and for the reset
  event's acknowledge. The ``reads_inflight`` and ``reads_cap`` tests use the same bound, because the drain
  waits at most for the media requests already sent, which the back end answers within 8 µs there.
* The full tag pool has no register. ``top_disable_full`` and ``top_delete_sq_parked`` show it by fetching more
  than 504 I/O entries while none completes, since the fetch hand-off waits only for a tag.
* In ``top_arb_wrr`` an urgent SQ counts as ready from the last R beat of its previous fetch. The 256 cycles
  allowed before a weighted grant counts against it cover the hand-off to kh_cmdctx, for which the specification
  gives no figure.
* ``top_arb_rr`` accepts 10% of an equal share either way.
* The firmware responder completes an admin command whose transfer ends with an error in XFER_EVT with Data
  Transfer Error, whatever the error.
* A PRP list read may cover the entries that the command's length needs beyond an entry with a nonzero offset, in
  the same list page, because the walker can only find the offset after the read.
* The BAR0 turn rule is measured at the port. A read waits from its AR handshake, or from the last R beat of the
  read before it if that is later, until its first R beat is presented. A write burst counts against it when the
  burst has a W beat in that time and its last beat comes before that R beat. A write waits from its AW handshake,
  or from the last W beat of the write before it, until its first W beat, and a read counts when it has an R beat in
  that time after the cycle that follows the AW handshake. That cycle is left out because the specification gives no
  R latency, and a read that the slave finished in the cycle of the handshake presents its last beat one cycle
  later. While R is held back, R beats of reads served earlier can fall into that time, so the write side is checked
  only while R ready is high.
* "A read that is accepted after the B response of a write" is read as an AR handshake in a later cycle than the B
  handshake. The order model takes R data as stable from its first valid cycle, which the BAR0 master checks.
* MSI-X message address dwords are written with bits 1:0 zero, as the PCI Express Base Specification asks of
  software, and vector control dwords with bit 0 only. A partial strobe merges its bytes into the dword.
* An FLR clear is taken to fall no earlier than the APB handshake of RESET_ACK and before ``flr_done_o`` rises, and
  a read whose data is presented from that handshake on and whose AR came before ``flr_done_o`` may return zero.
* The back end writes Write Zeroes blocks as zeros, with the guard of the zeros, the application tag and the seeded
  reference tag when the request carries the PI flag.
* ``top_pointer_view`` takes a doorbell's pointer as shown in PTR_SQ and PTR_CQ from the fourth cycle after its W
  handshake (the table of requests that meet in doc/interface.rst), and allows any value shown from the cycle in
  which the APB transfer is first presented to the cycle in which it ends.
* An abort whose ABORT_GO comes after the target's completion entry has been written, but before the B response
  that retires its tag, may report either result. ``top_abort_reuse`` then checks only that a tag in ABORT_RESULT
  is the target's and that the target completes once with its own status or Command Abort Requested.
* CTRL_STATUS does not show the draining state during an FLR, which the specification neither requires nor rules
  out. ``top_clear_traffic`` takes the drain from PM_STATUS bit 2 or its drain state as well.
* The doorbell probe counts only doorbells that find their SQ empty. A doorbell that arrives while the SQ's fetch is
  in flight is not measured against the 4-cycle target, because the specification does not say when the request
  of an SQ with a fetch outstanding must rise. ``top_doorbell_collide`` prints the cycles from such a doorbell, or
  from the last R beat of the fetch if later, to the next fetch AR, beside the same figure for measured doorbells.
* In ``top_ram_first_use`` a doorbell burst may miss the W handshake of one cycle, because the slave does not
  promise W ready on every cycle of a burst. A longer gap fails the test, because the cycle before the clear or
  after the creation of the admin queues might then be left out.
* The specification gives the 4-cycle wake only for an SQ tail doorbell. ``top_cq_full_sleep`` applies the
  requirement that a doorbell raises the arbiter's request within 4 cycles to the CQ head doorbell that frees a
  full CQ whose SQ still holds entries, and measures it at ``pm_clk_en_o[0]``, as the older measure of
  ``top_idle_power`` does. A round whose request is already high in the cycle before the doorbell is not measured,
  and the test fails when no round is.
* The specification holds a tag until the B response of its completion entry and hands a fetched entry a tag as
  soon as one is free, but gives no cycle count for that. ``top_abort_tag_return`` counts the commands in flight at
  the ports as the I/O entries whose fetch AR was taken, less the entries whose completion B has arrived. Full depth
  is the highest count in 15,000 cycles of traffic before the aborts, which exceeds the 504 I/O tags by the entries
  waiting in the fetch slots. The test prints the cycles from the B of each aborted Write's completion entry until
  the count is at full depth again, and judges only that this happens while the traffic goes on, which it does for
  at least 50,000 cycles after the last abort. For comparison it prints the same figure after completions without
  an abort.
* The AMBA AXI and AXI4-Stream protocols forbid combinational paths between the inputs and outputs of an interface,
  and ``top_comb_paths`` applies this to every output of the block. The AMBA APB Protocol Specification has no such
  rule, and a completer may decide PREADY, PRDATA and PSLVERR in the access cycle, so a path from an APB input to
  those three outputs is printed and allowed. doc/interface.rst lets ``msix_enable_i`` and ``msix_func_mask_i``
  stop an offer from starting in the same cycle, so a path from them to ``msix_valid_o`` is allowed in a cycle
  whose offer was not already waiting, and fails otherwise. Paths into ``pm_clk_en_o``, ``fw_irq_o``,
  ``flr_done_o`` and ``pm_quiesce_ack_o`` fail like any other.
* doc/interface.rst gives ``flr_req_i``, ``pm_quiesce_req_i`` and ``dft_test_en_i`` no same-cycle effect at the
  ports, so ``top_comb_paths`` holds them only to the port rules: an offer of the block that was waiting in the
  cycle before (valid high and ready low) must keep its valid and payload when one of them flips, on the BAR0 B
  and R, host AW, W and AR, media request, buffer B and R and MSI-X ports. Any other output may follow them and is
  printed. The one exception is ``pm_clk_en_o``, which must not follow ``dft_test_en_i``, because the requests are
  forced high only from the cycle after it rises. ``flr_req_i`` and ``dft_test_en_i`` are flipped only while low,
  because a fall of either in mid-operation is outside their use.
* ``top_quiesce_random`` allows the acknowledge to rise one cycle after the request falls and to fall one cycle
  after it, because the specification gives no latency for either. PM_CTRL is taken to act from the APB handshake
  of its write.
* ``top_sgl_list_stall`` bounds the growth of the PRP latency by one host read latency, the fixed 480 cycles of the
  host model in that test, on the mean and on the worst of 30 commands. Its back end answers in exactly 960
  cycles, so both runs see the same media timing.
