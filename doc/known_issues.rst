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
top_cmd_rate                     4 KiB Writes complete one command per 130.4 host R cycles
                                 not held back, against one per 128 (``make test``). The R
                                 channel carries 18,972 beats in those 19,034 cycles
                                 (99.7%). Each command needs its 64-byte SQ entry on that
                                 channel as well as its 128 payload beats, so the bus
                                 allows one command per 130 cycles at best. 512-byte Reads
                                 and Writes pass at one command per 47.4 cycles.
top_cmd_rate_lean                The same figures as the default build, 130.4 and 47.4
                                 cycles.
top_perf_seq                     Sequential Reads carry payload on 86.3% of open host W
                                 cycles (16,385 beats over 18,995), against 90% (``make
                                 test``), and 12.9% of the open cycles wait for a ready
                                 chunk from kh_media, because chunks prefetched for commands
                                 without a walker hold the read slots at the start of the
                                 window (see the missed target below). Sequential Writes
                                 pass at 95.9% (98.1% before Reads were handed to walkers
                                 in the order of chunk 0, which leaves the Read window
                                 unchanged but moves the start of the Writes). Before the
                                 tables of kh_buf, kh_cmdctx and
                                 kh_ptrwalk moved into RAMs the Reads gave 88.8% with 10.4%
                                 of chunk wait. Runs of each change alone on seed 1 gave
                                 85.4% with the two-stage slot allocator of kh_buf, 86.1%
                                 with the tag state pipeline of kh_cmdctx and 88.3% with the
                                 list rows of kh_ptrwalk. Why each of them adds chunk wait
                                 has not been broken down.
top_perf_seq_lean                Reads at 86.3%, as in the default build, and Writes at
                                 94.9% (18,100 beats over 19,073).
===============================  ==========================================================

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - One command per 128 cycles on 4 KiB Writes
     - Missed in ``top_cmd_rate`` (``make test``): one per 130.4 cycles in both builds, because the SQ entries
       share the host R channel with the payload, which bounds the rate at one per 130 cycles. The command path
       itself sustains one command per 47.4 cycles on 512-byte commands.
   * - 90% payload on 128 KiB sequential reads and writes
     - Missed on Reads in ``top_perf_seq`` and ``top_perf_seq_lean`` (``make test``): 86.3% of open host W cycles in
       both builds, of which 12.9% wait for a ready chunk from kh_media. Writes reach 95.9% and 94.9%. The Reads
       gave 88.8% on the RTL before the tables moved into RAMs (first table). The figures below are older.
       In the lean build seeds 2 to 5 give Reads of 86.1%, 85.8%, 83.5% and 86.3% and Writes of 97.4%, 90.1%,
       96.2% and 97.2% (the binary of ``dv/run_tests.py`` with ``+verilator+seed+N``). The last ``make test`` gave
       84.9% on the RTL before the BAR0 W ready change of kh_regs. The best Read figure was 90.1%, with seed 1 on
       the RTL of the previous landing, and it moves by several points with the seed. With the media job store alone (before the BAR0 skids and the drain changes), ``dv/run_tests.py`` runs
       gave 88.3%, 87.0% and 88.0% with seeds 1 to 3. Runs of ``perf_seq`` with other seeds on the RTL before the media job store
       (the binary of ``make test`` with ``+verilator+seed+N``, default build), without and with the BAR0 intake
       skids of kh_regs, gave these Read figures:

       ====  ==============  =============  ===============
       Seed  Before skids    With skids     Chunk wait with
                                            skids
       ====  ==============  =============  ===============
       1     90.1%           87.0%          12.2%
       2     84.3%           87.3%          11.9%
       3     85.4%           87.1%          12.2%
       6     87.7%           86.5%          12.6%
       7     84.8%           86.8%          12.3%
       9     88.7%           88.1%          11.0%
       mean  86.8%           87.1%
       ====  ==============  =============  ===============

       The last column is the share of open W cycles that wait for a ready chunk from kh_media. The harness draws
       the back-end latencies from one random stream that the BAR0 master also draws from, so any change of BAR0
       timing redraws every later latency.

       The cause is the start of the Read phase, not a steady shortfall. A per-cycle trace of kh_media on
       ``top_perf_seq`` (``dv/run_tests.py``, default build, seed 1, on the RTL before the BAR0 W ready change,
       taken with a probe that is not part of the design) shows the host W at 94% of all cycles (about 99% of open cycles) in every 4,000-cycle bin from cycle
       20,000 until the queues drain, and at 13%, 13%, 6% and 24% in the bins from 4,000 to 20,000. The window runs
       from 16,108 to 36,108, so nearly all of its chunk-wait cycles fall in its first 3,500 cycles. At the start
       kh_media opens 24 Read contexts, none with a walker, and commands without a walker may allocate up to 8
       chunks each while kh_media holds fewer than 88 read slots. About 88 chunk requests therefore reach the back
       end at once, spread over 24 commands. The back end moves 32 B per cycle, the rate of the host W, and starts
       its data in order of due time, so these requests keep it busy from about cycle 8,000 to 20,000. The read
       class of kh_buf is at its cap of 96 in 16,551 of the 20,000 window cycles, so the four walker commands get
       a slot only when the host frees one of their own chunks. They hold about 15 slots together, 12.3 chunks at
       the back end and 2.3 ready on average, a lookahead of 4.0 of 8 on average (8 in only 7.7% of the
       command-cycles), and their new requests wait behind the start-up requests (request to status 2,900 to
       3,700 cycles for the first walker commands). The 20 commands without a walker meanwhile hold 70.5 READY
       chunks on average, which no walker can take before the first walker command ends at cycle 32,400. In the
       window the back end returns 148 chunks and the host takes 126. The lookahead is thus not short; the walker
       commands never get the slots for it. Neither the media request stream (0 cycles held), the slot channel
       (0), the job port (0) nor the issue queue limits the rate.

       On that RTL the lean build runs the same cycles in this window (16,138 beats over 19,001 open cycles, 2,716 of them
       waiting for a chunk). Seeds 2 and 3 give 86.8% and 87.1% in both builds (the binaries of
       ``dv/run_tests.py`` with ``+verilator+seed+N``).

       Two changes were measured on a modified copy of that RTL (``dv/run_tests.py --rtl-dir``, and the same
       binary with ``+verilator+seed+N``, default build). Allowing a command without a walker only its first chunk, the
       one its walk job waits for, gave 99.2%, 94.4% and 99.3% with seeds 1 to 3, with the host W at 94% from
       cycle 12,000. Raising ``walker_reserve`` from 8 to 32 gave 95.0%, 96.3% and 94.1%, with the start still
       reaching cycle 17,000. Neither is in the design, because with either one kh_media never holds the whole
       read class. ``top_disable_reads_cap`` then waits for its state (96 read slots, all held by kh_media, the
       case of DR3-3 in doc/design_review.rst) until its limit and fails before the drain (READ_SLOTS reads 52
       after the first change and 58 after the second when it stops). After the first change
       ``top_flr_reads_cap`` fails the same way, and the ``media`` unit tests stop at their watchdog in the part
       that waits for the read class to reach the open limit. With the first change the DR3-3 case cannot arise
       at all (kh_media holds at most 4 x 8 + 20 x 1 = 52 read slots), so taking it means re-deriving those tests
       and that review row.

       The first change was then carried out in full on a copy of this RTL and its tests. ``top_disable_reads_cap``,
       ``top_flr_reads_cap`` and the drain part of the ``media`` unit test at the read cap were re-derived to drain
       with kh_media at the 52 read slots that it can then hold (all READY in the unit test), with the reason in the
       test and in the review row. With the scrub of READY slots in a drain limited to cancelled commands, as before
       DR3-3, the re-derived unit part fails. An assertion in kh_media and a check in the unit testbench hold a Read
       without a walker to its chunk 0. With ``top_perf_seq`` (seed 1 by ``dv/run_tests.py``, seeds 2 and 3 by its
       binaries) it gives these figures:

       ====  ===============  ================  ===============  ================
       Seed  Reads, default   Writes, default   Reads, lean      Writes, lean
       ====  ===============  ================  ===============  ================
       1     96.9%            96.0%             96.9%            95.8%
       2     99.2%            93.8%             99.2%            99.1%
       3     96.5%            94.5%             96.5%            76.1%
       ====  ===============  ================  ===============  ================

       ``top_perf_rand`` (99.3%, both builds), ``top_cmd_rate`` (132.2 and 47.4 cycles, the same as without it)
       and the bank ratio do not move, and the re-derived tests and the ``media`` unit tests pass in both builds.
       ``top_bank_ratio`` gives 1.000x, and 1.016x with PI, in 729,249 cycles against 730,103 without the change,
       and 1.000x in the lean build. Its default run under ``dv/run_tests.py`` stopped at the test's 600 s
       wall-clock limit on a loaded machine, so the figure comes from its binary run alone, which took 1,326 s
       (1,015 s without the change). The
       change is not in the design, because the lean Writes with seed 3 fall from 90.1% to 76.1%. The loss comes
       from the read tag weakness of kh_dmard listed below, which the change only sets off through the timing
       that the Writes start from, but it is a loss of the Write target all the same. The change would also make
       a single large Read at QD 1 wait one more back-end latency, because a Read that gets a walker would have
       only its chunk 0 in the buffer. Not every top-level test has been run with it.
   * - 480 MHz at the ASAP7 slow corner
     - Not shown on the RTL of this release, whose units were synthesized one by one after their tables moved into
       RAMs and never stitched (doc/synthesis.rst, "Tables in RAMs"). Alone, with the port budget, kh_buf misses by
       47.2 ps (``clr_i`` to ``slot_req_ready_o``) and kh_ptrwalk by 147.9 ps (``pm_ctl_i`` to the walkers' held
       entries) at the layout size, and kh_regs by 11.9 ps at the full size (``clr_i`` to the doorbell wakes). Each
       of these paths starts at a flop of kh_pm at the top. The lean build has never been synthesized. Before the
       tables moved, the whole design at the layout size met the clock before placement, with 81.8 ps of setup
       slack and no failing end (``make synth KH_BUILD=small``). The full size was last timed on older RTL and missed by 114.8 ps before placement, the
       best full-size figure after two rounds of changes, and it has not been synthesized since. That first whole-design timing
       (``make synth SYNTH_JOBS=4 NUM_CORES=1 ABC_AREA=1``, the units synthesized apart and the stitched netlist timed
       in one OpenSTA run, on the RTL of the previous release) gave WNS -114.8 ps and TNS -150.0 ps on 2 endpoints,
       both port-to-port paths from ``s_bar_wvalid_i`` through kh_regs to ``s_bar_awready_o`` and ``s_bar_arready_o``.
       Every path between flops meets the clock, the closest by 13.2 ps inside kh_media. The figure takes the
       synchronized reset as an ideal net (doc/synthesis.rst). It has not been measured on the RTL of this release or
       in the lean build. The BAR0 requests now enter kh_regs through skid buffers, so the three BAR0 readies come
       from flops. Timed alone (``make synth SYNTH_TOPS=kh_regs ABC_AREA=1 NUM_CORES=1``), kh_regs has no path left
       from a BAR0 input to an output, and misses by 206.5 ps on 50 port-to-port ends: ``clr_i`` to the doorbell wakes
       ``sq_db_o`` and ``cq_db_o`` (-206.5 ps), and the read ports toward kh_cpl, ``sqhd_qid_i`` to ``sqhd_o`` (-153.1
       ps) and ``cq_rd_qid_i`` to ``cq_rd_head_o`` and ``cq_rd_tail_o`` (-136.0 ps). At the top the wake paths start
       and end at flops of kh_pm. The stitched run has not been repeated with the skids. Units timed alone with the
       port budget: kh_ptrwalk -72.4 ps after its list read register (``make synth SYNTH_TOPS=kh_ptrwalk ABC_AREA=1
       NUM_CORES=1``), both failing ends from ``clr_i``; kh_cmdctx's registered ports have not been measured.
   * - Place and route, and the gate-level checks of a release
     - Missed after three rounds of layout runs. Layouts are made unit by unit. ``make pnr PNR_TOP=kh_pm`` passes
       every check of ``syn/pnr.sh`` on the RTL of this release, and ``make pnr PNR_TOP=kh_irq KH_BUILD=small``
       passed on older RTL (doc/synthesis.rst), and kh_irq has changed since. ``make pnr PNR_TOP=kh_pi
       KH_BUILD=small`` passes every check on this RTL after its utilization and density were lowered. In the
       second round, with the port delays referenced to a clock pin of the design, kh_sqarb, kh_pi, kh_dmawr and
       kh_regs at the layout size met setup and hold at the slow corner after global routing (worst setup slack
       13.0 ps in kh_regs, worst hold slack 9.7 ps in kh_sqarb, parasitics estimated), but none finished detailed
       routing: two were stopped after about 1 h 45 min in its first pass, and two were killed when the machine ran
       out of memory. So no unit has a layout of the RTL of this release, and the fast corner, the router DRC count
       and the extracted timing are not known for any of these four. kh_buf, kh_dmard, kh_cmdctx, kh_cpl and
       kh_media are each above 50,000 cells at the layout size and were not tried, nor was kh_ptrwalk (41,204
       cells at the layout size). ``make gates`` passed
       its reset check on the whole-design netlist at the layout size on older RTL. Its top-level test has never run
       on that netlist, because the Verilator build of a netlist of that size takes hours and was stopped twice in
       the conversion: after 910 s, and then, with the functional cell models written from Liberty (all 69 cell
       types of the 644,022-cell netlist matched the PDK's models in Icarus), when the machine's available memory
       fell to zero beside the layout runs.
   * - About 30,000 cells per unit at the layout size, kh_ptrwalk
     - Missed. ``make synth SYNTH_TOPS=kh_ptrwalk KH_BUILD=small NUM_CORES=1`` (ABC speed script) gives 41,204
       cells, 6,246 flops and six ``fakeregfile_32x46`` macros, down from 103,739 cells. The list entries are now in
       a register file. What is left is mostly per-walker state that is used every cycle: in a hierarchical Yosys
       run (doc/synthesis.rst) the four walkers hold about 17,500 generic cells, their head queues 1,400, the four
       list units 10,000 and the unit's own registers and arbiters 3,800. The AR register of each list unit, which
       the unit's AR stage registers again, and the segment register of each walker, which the output stage
       registers again, have not been removed.
   * - CI within about half an hour
     - Missed. One run of ``.ci/run`` on a clean clone on 8 cores took 2,612 s, of which ``make test`` took 2,135 s,
       with lint, elab and formal in its background (doc/build.rst). From its CPU time the same run would take about
       110 minutes on 2 cores, above the 100 minutes allowed there; no run on 2 cores has been made. The further
       seeds of the random tests now run in ``make regress``, outside CI, except those of ``top_media_errors``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Status
   * - Module size
     - kh_media (about 690 lines of logic) and kh_cmdctx_retire (about 880) are not split at about 600 lines, and
       kh_regs_ptr is about 816 lines with its assertions.
   * - Tables in RAM
     - The main tables of kh_regs, kh_cmdctx, kh_buf, kh_dmard, kh_ptrwalk and kh_cpl are in register files
       (doc/synthesis.rst, "Tables in RAMs"), but kh_cmdctx (62,869 cells), kh_buf (63,574), kh_dmard (60,532)
       and kh_ptrwalk (41,204) are still above the 30,000 cells that one layout takes at the layout size
       (``make synth SYNTH_TOPS=<unit> KH_BUILD=small``), and none of them is split into submodules for layout.
       kh_media (56,995, older RTL) was not changed. In kh_cmdctx the valid bits of the CID table and the
       cancelled-Write marks are still flops, and
       in kh_cpl the per-CQ pending counts at the full size. The 14 register-file copies that kh_regs keeps for
       kh_sqarb, kh_cpl and the firmware view are read in every cycle, because those readers give no read
       enable.

Thin margins
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Margin
   * - None
     - No target is met with a thin margin. The sequential payload target is missed (see Missed targets).

Weaknesses found by reasoning or by probes
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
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
     - An allocation of a command without a walker is issued while kh_media holds fewer than 88 read slots, but
       kh_buf grants it only while its read class, which also counts the slots delivered to walkers and not yet
       freed, is below 88. It then waits in kh_buf, and since kh_media keeps one allocation in flight, the walker
       commands' allocations wait behind it. In the traced ``top_perf_seq`` window (seed 1) three such
       allocations waited 1,072 to 1,227 cycles each, and walker allocations were held behind them for 2,634
       cycles.
   * - kh_ptrwalk
     - A chunk that needs more SGL descriptors than a walker may hold (data blocks shorter than about 1 KiB with one
       per segment, or a chunk spread over more than about 4 segments) is opened before all of them are read. The
       walker then holds its segment channel through each further list read. Toward the buffer the other walkers
       wait with it, and toward the host their end marks pass but their chunks wait.
   * - kh_ptrwalk
     - ``rd_chunk_ready_o`` depends on the offered chunk's walker and tag, and ``walk_job_ready_o`` on
       ``pm_ctl_i.drain`` and ``clr_i``, and ``rel_rd_ready_o`` and ``rel_wr_ready_o`` are ``~clr_i``, so these readies
       are not from the unit's own flops alone. A skid buffer on
       the ready chunks would delay them by a cycle against the 4-cycle window in which a stopping walker still takes
       its chunks, which has not been worked through. A registered ``walk_job_ready_o`` resets to 0, so it takes a
       job offered in the first cycle after reset only in the second cycle, which ``ptrwalk`` checks against. It
       was therefore left as it is.
   * - kh_ptrwalk
     - In the lean build the SGL logic of the walker is elaborated and tied off by ``Cfg.sgl_en``, not left out by
       a generate block, so synthesis removes it only by constant propagation.
   * - kh_dmard
     - At the layout size the 8 read tags are fewer than the 16 that a reserve of 2 for each of the 8 streams needs,
       so no reserve is kept there and the shared pool has no limit (RO-6 in doc/design_review.rst). With the drain
       stalled the walkers can take all 8 tags, and the stream that the drain then waits on cannot issue its next
       burst, which is the deadlock of DR-3. No test has hit it. ``dmard_small`` reports its reserve check as not
       run. A reserve of one tag per stream would keep the rule but leaves one burst in flight per stream.
   * - kh_dmard
     - The drain design for chunks of any number of segments relies on kh_ptrwalk keeping each chunk together on the
       segment channel. It was reviewed from its design note (DR2-1 to DR2-7 in doc/design_review.rst) and is covered
       by ``dmard`` and ``top_sgl_short``, but it has not been model-checked.
   * - kh_dmard
     - Sequential Writes can lose host R cycles to read tags held by the wrong chunks. Bursts are issued round robin
       between streams, but the drain starts, at each chunk boundary, any stream whose head burst is complete, so it
       can lock onto a chunk whose later bursts are not issued yet while complete bursts of chunks that it will take
       later hold every shared tag. That chunk then issues through the 2 tags its stream keeps, one pair per host
       latency, and the R channel idles. In the Writes of ``top_perf_seq`` the probe class "no read tag, drain waits
       for the burst at its head" takes 8.7% of the open R cycles with seed 3 in the lean build (Writes at 90.1%), and
       21.7% in the same run with the candidate change of kh_media described under Missed targets (Writes at 76.1%),
       although that change only moves the timing that the Writes start from. In every other run measured, ten in all,
       it takes at most 4.7%. These runs used the binaries of ``dv/run_tests.py`` with ``+verilator+seed+N``. The
       cause was found by reading the RTL against the probe classes, not by a trace. Draining chunks in the order in
       which their first burst was issued would remove the case, but it changes the drain rules of DR2-1 to DR2-7 and
       has not been built. A smaller change was measured on a copy of the RTL, together with the chunk-0 change of
       kh_media: the drain picks, round robin, a stream whose head chunk is fully issued (a count per stream of
       chunk-end bursts issued and not yet drained), and any startable stream only when none is. The lean Writes with
       seed 3 then reach 99.0% instead of 76.1%, with the probe class at 0.22%. With seeds 1 to 3 the Writes are
       96.0%, 93.8% and 97.4% in the default build and 95.8%, 99.1% and 99.0% in the lean build, and the Reads do not
       move. ``top_cmd_rate``, ``top_perf_rand`` and ``top_bank_ratio`` give the same figures as without it, and the
       ``dmard`` unit tests pass with it in both builds, as do 13 other lean and 12 other default top-level tests that
       were run with it. In that default run ``top_host_ooo`` and ``top_data_errors`` stopped at their 900 s
       wall-clock limit on a loaded machine near cycle 150,000 and have not been run to the end with it, and the
       read-cap tests ran in their old form and stopped at their precondition, as they do with the chunk-0 change
       alone. It is not in the design, because it has not been reviewed against DR2-1 to DR2-7 and the rest of the
       tests have not been run with it.
   * - kh_sqarb
     - An SQ whose CQ has no credit is retried every 64 cycles, so the unit's clock stays on while a CQ is full.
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
     - ``slot_req_ready_o`` depends on the offered operation and on the allocator's arbitration in the same cycle,
       because a set-ready must have taken effect at the handshake. The slot held for port 0 is one slot fewer for
       read allocations when the buffer is nearly full, and the first chunk header after a clear waits about two
       cycles for it.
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
   * - kh_cmdctx unit testbench
     - The path model of the fence test can also run inside ``cmdctx_random`` (``+path``). A lean run of it with
       seed 1 went out of step with the fence counts during the resets and clears of that test (counts of 1, 1 and
       1 in kh_cmdctx against 0, 2 and 0 in the model) and stopped with the mailbox empty for 20,000 cycles. The
       cause, a race of the testbench at a reset or clear or a fault of the counts, was not found, so
       ``cmdctx_random`` runs without the path model and the counts are not tested across a reset or clear in
       mid traffic. ``cmdctx_random_idle``, which only moved the path draws onto the main random stream, then
       repeats ``cmdctx_random``.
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
       in simulation. The unit does not itself hold a retirement back for an error that may still come, so the two
       kh_buf cases below are not covered.
   * - kh_buf
     - Two internal-error events are not ordered before the done event that they must precede, as found by
       reasoning: the failed slot check of a firmware chunk on port 0, which the transfer's ``EvHostDone`` from
       kh_dmard can overtake when the transfer is only a few beats long, and a refused ``SlotSetReady`` or
       ``SlotFree`` from kh_media, which kh_media does not wait for before its ``EvMediaDone``. A late event can
       miss the completion (a firmware transfer then reports success in XFER_EVT) and trips the assertion. Both
       come from a fault of firmware or of kh_media, and no top-level test provokes them.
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
     - ``cpl`` holds only to depth 18 and ``dmawr_trk`` only to depth 8 (``make formal``). Neither closed
       unbounded, so a fault that needs a tag to be reused in kh_cpl, or two commands to interleave over many
       bursts in kh_dmawr_trk, is not excluded by proof. The drain bound is proved only for kh_cpl_post, to depth
       26, with a host and consumers that never stall.
   * - Idle cause probes
     - The probes of ``dv/top/tests/kh_nvme_probes.sv``, bound into kh_nvme, read internal signals of kh_ptrwalk,
       kh_dmard, kh_dmawr, kh_regs and kh_sqarb by name, and compare the walker state with its encoding (4 for the list load, 5 for the chunk
       wait). A renamed signal stops the top-level build, but a new encoding would move cycles between causes
       without an error. The R mapping needs a fixed host read latency, and puts every idle R cycle in
       ``other`` without one. The doorbell assertion has not been run against a planted fault.
   * - kh_buf
     - The bank of a beat is taken from address bits 4:0 and the metadata rows are sized for 128 slots, whatever
       ``Cfg.banks`` and ``Cfg.slots`` say. A configuration with fewer than 32 banks puts beats on banks that do not
       exist (the crossbar's target assertion fails in ``top_io_basic`` at 4 banks), so the layout size keeps 32
       banks of 256 rows.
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
     - An SQ deleted while its fetch waits for host read data, and created again before that fetch ends, takes the
       old fetch's head write, and the new queue then shows stale entries from that head on (design review RG-3).
       Firmware that completes a Delete I/O Submission Queue only when INFLIGHT shows no entry of the SQ, as
       doc/interface.rst requires, never meets the case, because INFLIGHT counts a fetch from its issue. kh_sqarb
       itself does not refuse the create or drop the old head write, and no test makes firmware break the rule.
   * - kh_regs
     - The 14 register file copies behind ``sq_rd``, ``cq_free``, ``cq_rd``, ``sqhd`` and the firmware view are
       read in every cycle, idle cycles included, because the consumers give no read enable (design review RG-4).
       At full size that is 70 fakeregfile tiles read in every cycle of a unit that is never gated.
   * - kh_regs
     - The free count of ``cq_free`` and the doorbell checks of the CQ head are computed from register file outputs
       before any register, besides the SQ tail check that the plan allows.
