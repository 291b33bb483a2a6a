Known issues
============

Every test, target or feature that is known to fail or to be missing is listed here, with its reason. The first
table names failing tests as they appear in ``dv/tests.txt`` (add ``[default]`` or ``[lean]`` to name one build
only). ``make test`` still runs these tests, reports them apart and does not fail on them. The figures were measured
by ``make test`` unless another target is named.

Failing tests
-------------

===============================  ==========================================================
Test                             Reason
===============================  ==========================================================
top_cmd_rate                     Over seeds 1 to 8, 4 KiB Writes at QD 128 over 16 queues
                                 complete one command per 129.1 to 132.8 host R cycles not
                                 held back (130.4 at seed 1), and 4 KiB Reads one per 129.4
                                 to 130.2 host W cycles not held back (129.9 at seed 1),
                                 against one per 128 (``dv/run_tests.py``). ``make test``
                                 runs seed 1; seeds 2 to 8 were run with its binary and
                                 ``+verilator+seed+N``. Each Write needs its 64-byte SQ
                                 entry on the R channel beside its 128 payload beats, so R
                                 allows one Write per 130 cycles at best over a long run.
                                 The Write figures spread over 3.7 cycles between seeds
                                 (4.5 lean), the Read figures over 0.8 (1.4 lean). The
                                 window of about 19,000 open cycles holds 142 to 147
                                 completions, so one completion moves the figure by 0.9
                                 cycles, and a window can count Writes whose data came
                                 before it (seed 7 counts 147 completions against 18,836 R
                                 beats, enough for 144.9 Writes). R is idle for 0.5% to
                                 1.5% of its open cycles over these seeds (0.2% to 2.1%
                                 lean), 93% or more of them (86% lean) with the intake of
                                 kh_dmard full, waiting for a free stream context. Each
                                 Read's completion entry shares the W channel with its
                                 payload, and every completion burst carried a single
                                 entry, so W allows one Read per 129 cycles. Merging
                                 entries of one CQ would need each held for about 2,000
                                 cycles at this load, because the 16 CQs get an entry each
                                 in turn, and would still leave 128.5. 512-byte Reads and
                                 Writes pass at one command per 46.9 to 48.2 cycles.
top_cmd_rate_lean                Over seeds 1 to 8, Writes at 129.4 to 133.9 (130.2 at seed
                                 1), Reads at 129.2 to 130.6 (130.4) and 512-byte commands
                                 at 47.3 to 48.5 cycles, for the reasons of the default
                                 build.
===============================  ==========================================================

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - One command per 128 cycles on 4 KiB Writes and Reads
     - Missed in ``top_cmd_rate`` (``dv/run_tests.py``), over seeds 1 to 8: 4 KiB Writes at one per 129.1 to 132.8
       cycles (129.4 to 133.9 lean), against a bound of one per 130 cycles over a long run that the SQ entries on
       the host R channel set, and 4 KiB Reads at one per 129.4 to 130.2 cycles (129.2 to 130.6 lean), against a
       bound of one per 129 cycles that single-entry completion bursts on the host W channel set. The command path
       itself sustains one command per 46.9 to 48.5 cycles on 512-byte commands.
   * - 480 MHz at the ASAP7 slow corner
     - Met before placement at the full size. ``make synth SYNTH_JOBS=2 NUM_CORES=1`` on commit aaf9feb gives
       661,854 cells and 174.9 ps of setup slack at WC with no failing end (doc/synthesis.rst, "Whole design at the
       full size"). The layout size was last timed stitched on commit 5692e07, with 187.8 ps of slack, and the lean
       build has never been synthesized. Alone with the split port budgets at the layout size (``make synth
       SYNTH_TOPS=<unit> KH_BUILD=small NUM_CORES=1``) every unit timed on this RTL meets its budgets: kh_media
       with 163.7 ps (ABC area script) and 150.5 ps (speed script), kh_buf with 121.9 ps and 112.0 ps, kh_sqarb
       with 240.3 ps and 178.0 ps, kh_dmard with 290.6 ps and 287.9 ps, and kh_cmdctx with 217.5 ps (area
       script). kh_ptrwalk keeps 17.0 ps, on older RTL of that unit. Alone at the full size kh_cmdctx misses its
       budgets by 36.9 ps on 960 ends, from ``tag_ret_i`` to the fence batch flops of its tag pool, a path that the
       stitched run meets from the flop that drives it.
   * - Place and route of a release
     - Missed. Layouts are made unit by unit at the layout size (kh_pm at full size), one at a time, with port
       budgets whose output and input shares add up to at least the period on every path between units
       (doc/synthesis.rst, "Constraints"). With these budgets ``make pnr`` passes every check of ``syn/pnr.sh``
       (every net routed, no router DRC violation, positive setup and hold slack at WC and BC, minimum and maximum
       delays on every port) for kh_irq, kh_regs, kh_pm, kh_pi, kh_cpl, kh_dmawr and kh_sqarb (doc/synthesis.rst,
       "Layouts"). kh_sqarb passed at its second run, with its hold repaired to 40 ps before routing. kh_buf,
       kh_cmdctx, kh_dmard, kh_media and kh_ptrwalk are above the 30,000 cells that one layout takes and have no
       layout. Two rounds of layout constraints have been run (the 40% budget and the split budgets), so the
       layout of the release is recorded here as missed, with these figures as the best. Gates of the top-level glue between units (the ready gating and
       the wake terms) and the wires between units are in no unit's budget. The gate-level checks are listed in
       the next row.
   * - Gate-level checks of a release (``make gates``)
     - Missed. On the stitched netlist of this release at the full size (commit aaf9feb, 661,501 standard cells,
       from ``make synth``), the reset check passes in Icarus (``make gates GATES_CHECKS=reset``). The top-level
       test has no result on any netlist of this release. A run of it on that netlist was stopped in its Verilator
       build when the disk of the machine filled. At the layout size, on the netlist of earlier RTL (digest
       ``cb1520afbbb0``, 416,790 standard cells), with the cells renamed in groups of 1,000 instances per type, the
       Verilator conversion took 478 s and 9.2 GB, the compilation 896 s with 4 jobs, and ``io_basic`` passed in
       67 s. The lean build has no netlist, so neither check has run on it (doc/synthesis.rst, "Gate-level runs").
   * - About 30,000 cells per unit at the layout size
     - Missed by six units. Alone at the layout size (``make synth SYNTH_TOPS=<unit> KH_BUILD=small NUM_CORES=1``,
       with ``ABC_AREA=1`` for the area script) they give:

       * kh_cmdctx, 63,331 cells with the area script,
       * kh_ptrwalk, 43,920 cells with the speed script and 50,018 with the area script, on older RTL of this
         unit,
       * kh_dmard, 37,821 cells with the area script and 37,745 with the speed script,
       * kh_buf, 37,242 and 38,092,
       * kh_media, 31,295 and 28,947,
       * kh_sqarb, 31,215 with the area script.

       In kh_ptrwalk what is left is mostly per-walker state that is used in every cycle (doc/synthesis.rst,
       "Cells of kh_ptrwalk by module"). Each of those tables has 4 entries, one per walker, so the storage rule
       keeps them in flops. kh_dmard would lose about 2,200 more cells if it cut the next burst only for the
       context that its issue stage picks, but that version missed the clock by 18.4 ps with the area script and
       was not kept.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Status
   * - Module size
     - Counted as the lines that are neither blank nor comments, outside the assertion blocks, with declarations
       and instance port lists included, kh_cpl (730), kh_sqarb (699), kh_dmard (657), kh_media (655) and kh_cmdctx
       (648) are above 600, as is the top, kh_nvme (1,025, mostly instances). Without declarations and port
       connections no module has more than 430 lines. None of these five modules is split further.
   * - Tables in RAM
     - The main tables of kh_regs, kh_cmdctx, kh_buf, kh_dmard, kh_ptrwalk, kh_media and kh_cpl are in register
       files. In kh_media the tag-to-context map and the tag of each context are still flops, in kh_cmdctx the
       valid bits of the CID table and the cancelled-Write marks, and in kh_cpl the per-CQ pending counts at the
       full size. The 14 register-file copies that kh_regs keeps for kh_sqarb, kh_cpl and the firmware view are
       read in every cycle, because those readers give no read enable. None of the units above 30,000 cells is
       split into submodules for layout.

Thin margins
------------

The SDC has no clock uncertainty, so each slack in this table is the whole margin. The hold repair aims at 20 ps
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), and the routed wires take a few picoseconds of it back. The layouts
are those of doc/synthesis.rst, "Layouts" (``make pnr PNR_TOP=<unit> KH_BUILD=<build> NUM_CORES=3``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Margin
   * - Hold at BC, kh_sqarb layout
     - 12.3 ps, 0.6% of the period, on the flops of the fetch data into the fetch buffer RAM, after a hold repair
       aimed at 40 ps.
   * - Hold at BC, kh_pi layout
     - 13.3 ps, 0.6% of the period, on the removal of ``rst_ni`` at the flops of the read direction.
   * - Hold at BC, kh_cpl layout
     - 16.7 ps, 0.8% of the period.
   * - Hold at BC, kh_irq layout
     - 17.1 ps, 0.8% of the period.
   * - Hold at BC, kh_pm and kh_dmawr layouts
     - 18.5 ps each, 0.9% of the period.
   * - Hold at BC, kh_regs layout
     - 19.0 ps, 0.9% of the period.
   * - Setup at WC, kh_dmawr layout
     - 29.5 ps, 1.4% of the period, from ``axi_wr_rsp_i`` to the counts of the write-response tracker.
   * - Setup at WC, kh_ptrwalk alone before placement
     - 17.0 ps, 0.8% of the period, on the count flops of a walker's hold FIFO to ``rd_chunk_room_o``, whose output
       share is 85% (``ABC_AREA=1 make synth SYNTH_TOPS=kh_ptrwalk KH_BUILD=small NUM_CORES=1``). kh_ptrwalk has no
       layout.

Weaknesses found by reasoning or by probes
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - top-level harness
     - ``top_comb_paths`` flips every handshake input, ``bus_master_en_i``, the MSI-X masks, ``pm_quiesce_req_i``,
       ``flr_req_i`` and ``dft_test_en_i`` (the last two from low only), and one bit of each payload input per cycle
       in turn, so every payload bit about 11 times. It does not flip ``rst_ni``, and a path that needs two bits
       flipped together is not seen. ``flr_req_i``, ``pm_quiesce_req_i`` and ``dft_test_en_i`` are held only to the
       port rules (a waiting offer keeps its valid and payload, and ``pm_clk_en_o`` does not follow
       ``dft_test_en_i``), so a path from them to a ready or a new offer passes. It compares outputs only, so a flip
       that changed internal state without changing an output in that cycle would go unnoticed until a later
       cycle. ``m_host_rready_o``, ``m_host_bready_o`` and ``s_msts_tready_o`` stayed high in the whole window, so
       their inputs were never flipped against a stalled handshake.
   * - top-level harness
     - The completion order check ties a host read to its command by address at the AR, from the command's data
       buffer, its segments or the list entries its walk needs. A list read that lies outside those entries, or a
       read issued after its command has completed, is tied to no command and only counted (``finish`` prints the
       count).
   * - top-level storage tests
     - The fetch size is bounded by the free entries of the CQ less the commands fetched for it, so no CQ ever has
       more completions staged than room. ``top_cq_trickle`` reaches the reserved-tail hazard only through fetches
       that the CQ room cuts short (47 to 155 per round of 240 commands in both builds) and through head doorbells
       that open the room one entry at a time.
   * - top-level storage tests
     - The hand-off of a tag is not seen at the ports. ``top_abort_reuse`` shows that the tag pool is full (518
       entries fetched against 504 tags), so a freed tag is taken again at once, but the shortest gap it sees
       between a completion and the first media request of the tag's next command is 249 cycles.
   * - top-level storage tests
     - ``top_doorbell_collide`` measures a doorbell of the same SQ against the 4-cycle target only from 6 cycles
       after the last R beat of the SQ's fetch, because the probe does not count a doorbell that finds the fetch
       in flight (13 of 49 offsets). The head write of that fetch is not seen at the ports and can fall in those
       cycles, so a doorbell that meets it is shown only by the next fetch AR, which the test prints and does not
       judge.
   * - kh_irq
     - A message whose offer started before its vector was masked is still sent, as the port rules require. The
       ``irq`` unit test takes such messages in both builds, but the storms at the top level have not been seen to
       (their SUMMARY line counts them as messages held by a mask, and the count was 0 in ``top_reset_reads``,
       ``top_reset_reads_seed2`` and ``top_abort_storm``, and in their lean twins).
   * - kh_irq
     - A message that is marked stale by a write of its table entry goes back to its pending bit and is read again,
       so a PBA read in those few cycles can find the bit of a vector that is not masked set. The ``irq`` test
       makes such drops (8 in the default build, counted on a copy of the RTL), but it reads the PBA only after its
       traffic has stopped.
   * - kh_cmdctx order queues
     - A Write or DSM walk job that was queued when its command was cancelled stays in the queue, and if the tag
       is given to a new Write or DSM before the entry reaches the head, the new command takes that place, which
       can be ahead of walk jobs that became ready before it (stated in doc/interface.rst). No test provokes it.
   * - kh_cmdctx order queues
     - A cancelled command that waits for a media context is completed only when it reaches the head of its queue
       (kind and SQ class), so an abort of a command parked behind many others of its class waits as long as they
       do.
   * - kh_cmdctx order queues
     - The media job store keeps 8 order queues and the walk path one more, each a ``kh_sram_sp`` of 512 x 10
       bits, above the 4,096-bit limit, so each maps to macros. Neither their area nor the timing of the class
       pick (eight heads, each with a 512-way select of its cancel bit) has been measured by ``make synth``.
   * - kh_cmdctx unit testbench
     - The testbench draws the room inputs independently of its media ready, so the take within two cycles that
       kh_media promises for a job of a kind with room is checked only at the top level (assertion in kh_media).
   * - kh_media
     - A Read without a walker allocates only its chunk 0, so a Read that gets a walker has only that chunk in the
       buffer, and a single large Read at low queue depth waits one more back-end latency for its chunk 1. No test
       measures the latency of a lone Read.
   * - kh_media
     - The conditions under which a Read without a walker asks for its chunk 0 count 4 chunk reads that kh_buf
       port 1 has taken and not yet freed, and 4 write slots that kh_media does not see, from the skid and fill
       queue depths of kh_buf. Nothing checks these figures against kh_buf at elaboration, so a deeper queue there
       would let a chunk 0 allocation wait in kh_buf again. kh_nvme asserts that it is answered within 32 cycles,
       and the top-level tests run with that assertion. At the layout size the conditions leave room for chunk 0
       of only a few Reads while walkers hold chunks, which serializes them. It costs rate only.
   * - kh_media
     - The cancel scan takes a cancel only in a cycle in which kh_media is busy or woken. kh_nvme keeps the cancel
       wake for 8 cycles after ``media_cancel`` falls, one full scan, so the scan finds a cancelled context only if
       the tag's cancel bit stays set that long. It does, because the tag returns only after the completion's B
       response, but nothing asserts that bound. No test aborts a Read after its media phase while every walker
       is busy, which is the case that relies on the one-cycle cancel wake from kh_cmdctx.
   * - kh_cpl, kh_dmard, kh_irq
     - Some busy terms rise one to three cycles after a wake, from a registered copy of an input: the CQ request
       vector of kh_cpl takes the CQ room two cycles after the head doorbell, a segment waits one cycle in the input
       skid of kh_dmard before it opens a stream, and the message wants of kh_irq follow a time-base or unmask
       wake. They stay inside the 4-cycle hold (one cycle of margin for kh_cpl), and ``g_busy_asrt`` in kh_nvme
       would fail if a pipeline grew past it. A probe on a copy of the RTL that flags a busy level rising after a
       cycle without busy or wake found these and the first drain cycle in 14 top-level tests of the default
       build, and nothing in kh_cmdctx, kh_ptrwalk, kh_dmawr, kh_buf or kh_pi.
   * - kh_media
     - The rule that a done event waits for the slot operations of its command's statuses is checked by an
       assertion in kh_media, which runs in every ``media`` and top-level test. No ``media`` phase yet refuses
       the ``SlotFree`` of a Write's last chunk or the ``SlotSetReady`` of a Read's last chunk, or holds
       ``slot_req`` ready low for a long time, so the rule is not exercised in that state.
   * - kh_media
     - A chunk is delivered only when its walker has a free hold place (HL-1 in doc/design_review.rst). The
       ``media`` and ``ptrwalk`` unit testbenches tie the new room input to 1 or leave the output open, so only the
       top-level tests exercise the rule.
   * - kh_media
     - A status is matched from the third cycle after it reaches the head of its queue, once it has read its
       context's counts and window slot from their register files, and only the 4-place status queue absorbs a
       burst. Status rates above one per 3 cycles for a long stretch have not been tested. A write of one of those
       tables after the read restarts the match, which matters only for stray statuses, and no unit or top-level
       run has reached that restart.
   * - kh_media
     - The tag-to-context map and the tag of each context stay in flops, because three and seven readers match
       them in the cycle an item is offered, and moving them into register files needs a pipeline stage. At the
       full size the map has 512 entries behind three 512-way selects.
   * - kh_media
     - A context is released one per cycle from a registered pick, so ``media_room_o`` rises one cycle after a
       release. kh_cmdctx only waits for room, and ``media_job_ready_o`` is low in the cycle after a job is taken,
       while the context opens from a staged copy. Both cost rate only.
   * - kh_ptrwalk
     - A chunk that needs more than 66 SGL entries besides its current one (data blocks shorter than 64 bytes on
       average) is opened when the walker's 66 places are full, before all of its descriptors are read. The walker
       then holds its segment channel through each further list read. Toward the buffer the other walkers wait
       with it, and toward the host their end marks pass but their chunks wait. Chunks of 64-byte blocks or longer
       are covered before they open (``ptrwalk``, ``top_sgl_walk_latency_64``).
   * - kh_ptrwalk
     - ``rd_chunk_ready_o`` depends on the offered chunk's walker and tag, and ``walk_job_ready_o`` on
       ``pm_ctl_i.drain`` and ``clr_i``, and ``rel_rd_ready_o`` and ``rel_wr_ready_o`` are ``~clr_i``, so these readies
       are not from the unit's own flops alone. At the top ``clr_i`` comes from a flop of kh_pm, and the SDC leaves
       these paths 30% of the period. A skid buffer on
       the ready chunks would delay them by a cycle against the 4-cycle window in which a stopping walker still takes
       its chunks, which has not been worked through. A registered ``walk_job_ready_o`` resets to 0, so it takes a
       job offered in the first cycle after reset only in the second cycle, which ``ptrwalk`` checks against. It
       was therefore left as it is.
   * - kh_ptrwalk
     - In the lean build the SGL logic of the walker and of the list unit is elaborated and tied off by
       ``Cfg.sgl_en``, not left out by a generate block, so synthesis removes it only by constant propagation.
       The entry queues keep 64 places per walker in the lean build too, although a PRP walk never reserves more
       than 12, so the lean build carries the four ``fakeregfile_128x64`` macros that only SGL needs. The lean
       build has not been synthesized.
   * - kh_dmard
     - At the layout size the 8 read tags are fewer than the 16 that a reserve of 2 for each of the 8 streams needs,
       so 2 tags are kept there for the chunk that the drain is locked on (SQ-2 in doc/design_review.rst). Without
       it ``top_small_mixed`` hung once the chunk 0 rule of kh_media changed its timing. The rule was built from the
       review's proposal. ``dmard_small`` checks it at every issue and in a phase that makes a waited-for burst
       take a kept tag, and an assertion bounds that issue, but its RTL has not had an independent review. With
       the rule the layout size keeps fewer bursts in flight. The bound is asserted at the layout size only.
   * - kh_media
     - At the layout size the free-slot condition of the chunk 0 rule reads held + delivered + 4 + written + 4 + 2
       < 16, so it fails whenever kh_media holds 6 or more write slots, whatever the Reads hold. The write class
       may hold up to 12. Under a sustained Write stream that keeps 6 or more write slots waiting for their status,
       a new Read never sends its chunk 0 allocation, gets no walker and can wait without a bound. At the default
       size the write class cap of 96 stays below the 116 slots that the condition allows for held, delivered and
       written slots together, so there the wait ends once the Reads with a walker finish. The condition was left
       as it is, because a fix changes the slot budget that SQ-1 was reviewed against. No test covers the case.
   * - kh_dmard
     - The drain design for chunks of any number of segments relies on kh_ptrwalk keeping each chunk together on the
       segment channel. It was reviewed from its design note (DR2-1 to DR2-7 in doc/design_review.rst) and is covered
       by ``dmard`` and ``top_sgl_short``, but it has not been model-checked.
   * - kh_media
     - The scrub of READY slots in a drain (DR3-3) is needed only when a walker allocation waits at the read cap and
       no delivered chunk is left for port 1 to free. Since a Read without a walker allocates only its chunk 0,
       no top-level test reaches that state: ``top_disable_reads_cap_small`` and ``top_flr_reads_cap_small`` drain
       at the cap but pass on a copy of the RTL that scrubs only cancelled Reads (SQ-3). The ``media`` unit test
       reaches it and fails on that copy.
   * - kh_dmard
     - The drain prefers a stream whose head chunk is fully issued, but once it has started a chunk it stays with it,
       so a chunk whose later bursts wait for tags can still idle the R channel. In the Writes of ``top_perf_seq`` the
       probe class "no read tag, drain waits for the burst at its head" takes up to 3.33% of the open R cycles with
       seeds 1 to 3 in both builds (none at seed 1 in the default build; Writes at 95.7% to 99.9%). Under the
       interleaved R data of ``top_cmd_rate`` 86% or more of the idle R cycles of the 4 KiB Writes (seeds 1 to 8, both
       builds) wait for a free stream context, while finished commands hold their tags and contexts. A drain pick that
       prefers, among fully issued commands, the one with the fewest bursts still arriving was run on seed 1 only, on
       the RTL before the reorder bank changes (130.3 cycles against 132.2 without it). One seed cannot tell that from
       the spread between seeds, its timing was not measured, and it is not in the design.
   * - kh_sqarb
     - An SQ that sleeps on a full CQ is woken by every posting to that CQ, although a posting lowers the free count
       and the outstanding count alike, and by every CQ head doorbell of it, refused ones included. Each wake costs
       one pass of the grant pipeline per sleeping SQ, and the SQ sleeps again if the credit is still zero. A failed
       fetch wakes every sleeping SQ. The design review of the sleep (doc/design_review.rst) worked from its
       documents.
   * - kh_sqarb
     - The kh_nvme assertion that kh_sqarb is clocked for a CQ head write report while an SQ sleeps, and through
       the delay of a posting, has not been run against a planted fault. By reasoning, the earlier wake on decode
       alone also met it, because kh_pm holds every enable for at least 2 cycles.
   * - kh_sqarb
     - Each SQ keeps its CQ id in flops (129 x 8 at full size) with two compares against the room events, so that
       every sleeping SQ is matched in one cycle. The area of this has not been synthesized.
   * - kh_sqarb
     - ``ready_wake_o`` comes from a flop that notes, in a clocked cycle of a stop, that a non-empty SQ is kept out
       of the ready set, so the rise of the fetch enable raises no wake. An SQ rung before CSTS.RDY rises is
       therefore fetched only after the next wake of kh_sqarb, at the latest the next SQ tail doorbell. The host
       must wait for CSTS.RDY before ringing, so this costs nothing to a host that keeps the rule, and no test
       rings early. The flop is loaded from ``sq_nonempty_i``, which rises up to 3 cycles after the doorbell that
       wakes the unit, inside the 4-cycle hold of kh_pm, with one cycle of margin.
   * - kh_sqarb
     - The per-kind entry channels (the admin queue of four entries beside the I/O queue) and the registered ready
       wake have been synthesized only in kh_sqarb alone at the layout size, where it meets its budgets with 240.3
       ps (31,215 cells, ABC area script) and 178.0 ps (speed script) of setup slack before placement (``make synth
       SYNTH_TOPS=kh_sqarb KH_BUILD=small NUM_CORES=1``). The full size, with 129 SQs, was not synthesized alone.
   * - kh_pm
     - A drain raises its reset event after every unit has been idle for 20 cycles. The count covers the 16 cycles
       in which kh_media may still act on a cancel that kh_cmdctx took (DR3-4), a bound that kh_nvme asserts, and
       was not derived for any other unit. No top-level test makes kh_media act on a cancel in the last cycles of a
       drain, so the case is covered by reasoning and by the cycle model of ``pm`` only.
   * - kh_regs
     - W ready is raised only for the beats of the burst that the burst engine serves, and only while the B queue
       will have room, so the first beat of a write burst is accepted in the cycle after the engine takes its AW.
       Single-beat BAR0 writes are therefore taken every second cycle, where the intake skids alone allowed one per
       cycle. A beat of the MSI-X window still waits in the intake for kh_irq, and so does a later beat of the same
       burst outside the window (an INCR burst past the table end). No latency target applies to them, and a
       doorbell beat never follows them in a burst.
   * - kh_regs
     - The BAR0 intake skids are not cleared, so the slave can accept a beat in the cycle of a clear, although no
       port should accept a transfer while the logic behind it is in a clear. At a controller reset clear the beat
       takes effect after the clear (a doorbell then finds its queue deleted and is refused), and at an FLR clear
       it is discarded and its burst still gets its B. Readies that fell with ``clr_i`` would again depend on an
       input of kh_regs.
   * - kh_regs
     - The FLR discard covers the W beats that the BAR0 slave has accepted up to the end of the clear. A write that
       the host sent before the FLR but that the PCIe controller presents only after the clear would still take
       effect, so the design relies on the PCIe controller delivering every posted write ahead of ``flr_req_i``.
       A burst that spans the clear is split: its beats up to the clear are discarded and the later ones act. The
       same holds for a write whose AW the slave accepted before the clear but whose W beats it accepts only after
       it, because W ready rises only in the cycle after the engine takes the AW. No test places an AW there.
   * - kh_regs
     - The registered reads of the pointer file (``cq_free_q``, ``sq_rd_tail_q``, ``sq_rd_head_q``) load in every
       cycle, because kh_sqarb gives kh_regs no valid with the queue it names. The read ports toward kh_cpl
       (``cq_rd``, ``sqhd``) and the firmware view are still combinational from a port to a port.
   * - kh_buf
     - ``slot_req_ready_o`` depends on the offered operation code and ``clr_i`` for an allocation. The slot held
       for port 0 is one slot fewer for read allocations when the buffer is nearly full, and the first chunk
       header after a clear waits about two cycles for it.
   * - kh_buf
     - The order of a refused kh_media operation ahead of the command's done event is tested at unit level only
       (``buf``), because no top-level test makes kh_media send an operation that kh_buf refuses, so at the top
       level kh_media's done events wait only behind operations that kh_buf takes. The firmware chunk case is also
       run at the top level (``top_admin_xfer_slot``), where the data of a good transfer is not read back from
       the slot. While a firmware chunk is between kh_dmard and the bank RAM, the events of every admin tag from
       kh_dmard wait, not only those of the transfer, and an I/O event behind them in kh_dmard's single event
       register waits too. The timings of the top-level case ``top_admin_xfer_slot_load`` (a firmware done right
       behind an I/O done, or a firmware header still in kh_pi when kh_dmard reports done) are reached by random
       traffic, and no test measures how often they occur.
   * - kh_buf
     - The write data files and return queues of the crossbar are 32 words deep at every size, the smallest
       ``fakeregfile_32x46``, set in kh_buf and kh_buf_xbar rather than in ``kh_cfg_t``. At the layout size their
       24 tiles and the 9 RAMs make 33 macros in a unit of 35,761 cells, and no layout has placed them yet. The
       return queues grew from 8 to 32 places with this, which lets a read port run further ahead of its consumer.
   * - kh_buf
     - Read allocations of kh_media, and the slot set aside for port 0, wait while a firmware allocation is offered
       or executed, also while it waits with every slot in use, so a freed slot goes to firmware first. No test
       measures how long a read allocation or the first port 0 chunk header waits behind firmware. kh_nvme asserts
       that a read allocation without a walker is answered within 32 cycles, and such an allocation can now wait
       about 17 cycles behind a firmware allocation. The worst case of the firmware bound (16 cycles from the first
       offer, with the three other clients requesting in every cycle) is asserted in every test but built by none.
   * - kh_buf
     - ``SlotSetReady`` checks the slot's state and class but not its owner tag. kh_media sends it only for a slot
       that its window holds for the status's command, so a status that names another command's slot is dropped
       there, and kh_buf does not check it again.
   * - kh_cmdctx
     - ``sqe_ready_o`` and ``evt_ready_o`` are flops, loaded from the offer of the cycle before. The drain therefore
       stops the entry port one cycle late, and an entry offered in the first drain cycle can be taken (it is then
       completed with Command Aborted due to SQ Deletion). An event ready can be high in a clear if the event was
       offered in the cycle before. At the top level no unit should offer an event then, because kh_pm raises the
       reset event only after every unit has been idle for 20 cycles, which covers kh_media's 16-cycle cancel
       scan (DR3-4), but nothing in kh_cmdctx enforces it. An assertion checks that no event is taken in a clear.
   * - kh_cmdctx
     - The tag of a cancelled Write or DSM is free again after at most 40 exits of the path segments that it waits
       on, which is 5,448 cycles only over cycles in which the path is not held. kh_pi holds the final beat of a
       failed chunk until kh_cmdctx takes its error event, and that intake can wait for firmware to read XFER_EVT,
       so a fenced tag behind such a chunk waits as long as firmware does (FE-3). No test holds XFER_EVT full with
       a fenced tag behind a failed chunk.
   * - kh_cmdctx
     - The cycle bound of the fence (5,448 cycles in which the path is not held) is not checked in any test that
       can hold the path. ``top_abort_storm`` kept one tag fenced for 14,776 cycles with 8 exits and
       ``top_stale_fill`` one for 51,626 cycles with 3 exits (``python3 dv/run_tests.py``, seed 1). The stall of
       ``top_stale_fill`` is the held media request stream, which the bound leaves out, but which held cycles
       make up the wait of ``top_abort_storm`` was not measured. The bound in exits, which kh_cmdctx_tags asserts,
       held in both.
   * - kh_cmdctx
     - The fence counts of kh_cmdctx can miss chunk ends in a drain, because the unit's clock may stop then. An exit
       at a zero count is ignored there and the clear zeroes the counts, so this relies on every drain ending in a
       clear, as kh_pm does.
   * - kh_cmdctx
     - An abort of an admin command is reported as not aborted, so firmware must abort admin commands itself.
   * - kh_cmdctx
     - The unit records an error only while its command is in flight, so it relies on every source sending a
       command's errors before the command's last done event. kh_ptrwalk, kh_dmard, kh_dmawr, kh_pi, kh_media and
       port 1 of kh_buf keep that order by construction, and an assertion in kh_cmdctx_retire reports a late error
       in simulation. The unit does not itself hold a retirement back for an error that may still come. kh_buf
       orders its port 0 errors by holding the admin events of kh_dmard at the top level (``fw_hold_o`` and a
       count of firmware headers in kh_pi), and its refusals
       of kh_media operations by answering them only after the error event has been taken.
   * - kh_cpl
     - After a CQ write error, the entries reserved by the failed burst are never written. If firmware writes
       RESUME instead of resetting the controller, the later entries of that CQ are posted behind a gap that the
       host cannot pass, which is why the specification leaves the CQ unusable until a controller reset.
   * - kh_cpl_post
     - The drain bound assertion pauses its count while a burst is open and the host presents no B. A burst is
       open from the start of its walk, so a walk or a W stream that stops after its AW, or an AWID list that is
       never emptied, looks like a burst waiting for its write response and is not caught by the assertion.
       It does catch a unit that refuses B or stops its returns (planted on a copy and run with
       ``cpl_post_busy``).
   * - Formal proofs
     - ``cpl`` holds only to depth 20 (29 s in ``make formal PROOFS=cpl``) and does not close unbounded, so a fault
       that needs a tag to be reused in kh_cpl, about 36 steps, is not excluded by proof. k-induction, PDR and a
       fast-host variant were tried and did not close or reach the reuse (doc/formal.rst). ``dmawr_trk`` is proved
       unbounded by k-induction at depth 8 (13 s). The drain bound is proved only for kh_cpl_post, to depth 26, with
       a host and consumers that never stall.
   * - Idle cause probes
     - The probes of ``dv/top/tests/kh_nvme_probes.sv``, bound into kh_nvme, read internal signals of kh_ptrwalk,
       kh_dmard, kh_dmawr, kh_regs and kh_sqarb by name, and compare the walker state with its encoding (4 for the list load, 5 for the chunk
       wait). A renamed signal stops the top-level build, but a new encoding would move cycles between causes
       without an error. The R mapping needs a fixed host read latency, and puts every idle R cycle in
       ``other`` without one. The doorbell assertion has not been run against a planted fault.
   * - Design review
     - The latest changes of four units have had no design review in doc/design_review.rst, only their unit and
       top-level tests: the precedence of a firmware allocation in kh_buf, the dropped fetch and the registered
       ready wake of kh_sqarb, the counters, window slots and status counts of kh_media in register files with the
       registered context release, and the reorder bank writes from the intake stage with a 4-beat drain output
       queue in kh_dmard.
   * - kh_sram_sp
     - The address assertion of the RAM wrapper has no reset term, because the wrapper has no reset. In a two-state
       simulation that starts from random values, a clock edge before the reset has acted can therefore find a
       RAM enabled at an address out of range. The top-level harness applies reset before the first edge for this
       reason (doc/verification.rst), and a testbench that clocks the design before its reset must do the same.
   * - Layout size
     - The width warnings of the layout size (a queue ID, tag or slot field wider than its table index) are waived
       as a group in ``rtl/lint/verilator_small.vlt`` and were not reviewed site by site, so an index that could
       exceed its table at that size would not be reported.
   * - kh_sqarb
     - A create of an SQ drops every fetch of it whose last beat has not been judged (design review RG-3), but a
       fetch whose last beat was judged before the create still hands its entries on after the create, with the
       SQ's id and the CQ it was fetched for. If the new SQ uses the same CQ, they look like commands of the new
       queue. The entries can be in the fetch buffer, the output queue or kh_cmdctx. Firmware that completes a
       Delete I/O Submission Queue only when INFLIGHT shows no entry of the SQ, as doc/interface.rst requires,
       never meets the case, and ``top_sq_recreate_fetch`` covers only the dropped fetch. The new queue's first
       fetch also waits for the dropped fetch to end, up to one host read latency.
   * - kh_regs
     - The 14 register file copies behind ``sq_rd``, ``cq_free``, ``cq_rd``, ``sqhd`` and the firmware view are
       read in every cycle, idle cycles included, because the consumers give no read enable (design review RG-4).
       At full size that is 70 fakeregfile tiles read in every cycle of a unit that is never gated.
   * - kh_regs
     - The free count of ``cq_free`` and the doorbell checks of the CQ head are computed from register file outputs
       before any register, besides the SQ tail check that the plan allows.
   * - kh_rst_sync
     - The structure of the reset bypass is checked on the netlists of ``make synth`` only (``kh_rst_sync`` alone and
       ``kh_nvme``). ``kh_nvme`` has no layout, so the check has not run after placement, where the two cells are
       kept by the ``dont_touch`` that the SDC sets in OpenROAD.
   * - Port budgets
     - The shares of the unit interfaces were placed from the delays of unit netlists before placement. A port with
       a long output share (70% to 80% of the period) leaves its driver 20% to 30% for the flop, the output and the
       wire to every receiver, and kh_pm's ``clr_o`` and ``pm_ctl_o`` reach every unit. The wires and the glue gates
       between units are timed only in the stitched run, with ideal wires. The shares were checked against the unit
       connections of ``rtl/kh_nvme.sv`` once, when they were set, and nothing checks them when a port or a
       connection changes.
