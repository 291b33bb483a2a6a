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
top_cmd_rate                     4 KiB Writes complete one command per 131.2 host R cycles
                                 not held back, against one per 128. The R channel carries
                                 18,902 beats in those 19,030 cycles (99.3%), because each
                                 command needs its 64-byte SQ entry on that channel as well
                                 as its 128 payload beats, so the bus allows one command
                                 per 130 cycles at best. 512-byte Reads and Writes pass at
                                 one command per 46.0 cycles.
top_cmd_rate_lean                4 KiB Writes at one command per 133.2 cycles, for the same
                                 reason.
top_tag_fill_mixed               Fetching stops well below the 504 I/O tags with the host
                                 AW channel held off, and with the back end at 120 us (see
                                 the tag use weakness below).
top_tag_fill_mixed_lean          The same, in the lean build.
top_io_basic_small               Stops in cycle 0 on the address assertion of
                                 ``kh_sram_sp`` in ``u_sqarb.u_cfg_ram`` at the layout size
                                 (see the layout size weakness below).
===============================  ==========================================================

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - One command per 128 cycles on 4 KiB Writes
     - Missed in ``top_cmd_rate`` (``make test``): one per 131.2 cycles, and 133.2 in the lean build, because the
       SQ entries share the host R channel with the payload. The command path itself sustains one command per 46.0
       cycles on 512-byte commands.
   * - 480 MHz at the ASAP7 slow corner
     - Missed by 114.8 ps before placement, the best figure after two rounds of changes. The first whole-design
       timing (``make synth SYNTH_JOBS=4 NUM_CORES=1 ABC_AREA=1``, the units synthesized apart and the stitched
       netlist timed in one OpenSTA run, on the RTL of the previous release) gave WNS -114.8 ps and TNS -150.0 ps on
       2 endpoints, both port-to-port paths from ``s_bar_wvalid_i`` through kh_regs to ``s_bar_awready_o`` and
       ``s_bar_arready_o``. Every path between flops meets the clock, the closest by 13.2 ps inside kh_media. The
       figure takes the synchronized reset as an ideal net (doc/synthesis.rst). It has not been measured on the
       RTL of this release or in the lean build. A change of kh_regs (skid buffers on the BAR0 intake, registered
       ``cq_rd`` and ``sqhd`` reads with kh_cpl taking a new completion every second cycle, and queue flags updated
       on each write) removes those paths and met the clock alone at +212.2 ps with 145,918 cells, but lowered the
       sequential Read payload of ``top_perf_seq`` from 90.1% to 87.1% on its own, and was not taken. The cause of
       the loss was not found. Units timed alone with the port budget: kh_ptrwalk -72.4 ps after its list read
       register (``make synth SYNTH_TOPS=kh_ptrwalk ABC_AREA=1 NUM_CORES=1``), both failing ends from ``clr_i``;
       kh_cmdctx's registered ports have not been measured.
   * - Place and route, and the gate-level checks of a release
     - Not done. ``make pnr PNR_TOP=kh_pm`` passed (no router DRC violation, setup 764.1 ps and hold 9.3 ps at WC,
       setup 1,043.4 ps and hold 1.1 ps at BC), with the checks of ``syn/pnr.sh`` as they were before its latest
       additions. The whole design at the layout size (``make pnr PNR_TOP=kh_nvme KH_BUILD=small``) was stopped
       after 2 hours 40 minutes, still in the flow's Yosys synthesis on a loaded machine, and no other unit has been
       placed and routed. ``make gates`` is in place but has not run on a netlist of the whole design at either
       size. A Verilator build of the full-size netlist (over 1,100,000 cells) for the top-level test is not
       expected to fit the time of a run, so the gate-level test is meant for the layout size.
   * - CI within about half an hour
     - Missed. One run of ``.ci/run`` on a clean clone on 8 cores took 2,382 s, of which ``make test`` took 2,049 s,
       with lint, elab and formal in its background (doc/build.rst). The top-level tests with the longest random
       traffic and their extra seeds set the time.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Status
   * - Module size
     - kh_media (about 660 lines of logic) is not split at about 600 lines.
   * - Tables in RAM
     - The pointer file of kh_regs (129 queues of six 16-bit pointers, 12,384 flops) and the per-tag and per-queue
       tables of kh_cmdctx, kh_dmard and kh_buf that are read one entry per cycle are still held in flops behind
       wide selects. doc/synthesis.rst lists them by submodule.

Thin margins
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Margin
   * - 90% payload on 128 KiB sequential reads and writes
     - Met in ``top_perf_seq`` and ``top_perf_seq_lean`` (``make test``), with almost nothing to spare on Reads.
       Reads carry payload on 90.1% of open host W cycles in both builds (17,138 beats over 19,030 cycles). Of
       the open W cycles, 9.0% wait for a ready chunk from kh_media. Writes reach 96.3% in the default build and
       91.5% in the lean build. Their largest remaining cause is a read tag shortage while the kh_dmard drain
       waits for the burst at the head of its chunk (2.2% of open R cycles in the default build and 5.5% in the
       lean build). Each figure
       comes from one seed, and small changes elsewhere move the Read figure by several points (a kh_regs change
       that was not taken gave 87.1%).

Weaknesses found by reasoning or by probes
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Tag use under mixed traffic
     - With 4 KiB Reads and Writes mixed on eight SQs, the block stops taking new entries at 160 commands in flight
       with the host's AW channel held off, and again at 160 with the back end at 120 µs, far below the 504 I/O
       tags (``top_tag_fill_mixed``, both builds). The entry pipeline of kh_cmdctx waits for room in its two-entry media and Write
       walk job queues for every entry, so a Read waiting for a kh_media context, or a Write waiting for a walker,
       holds back the entries of every SQ. A change that parked both jobs by tag and picked them round robin by tag
       reached every tag in that test, but it also served parked commands in tag order rather than in fetch order,
       so the urgent class and the WRR ratios of ``top_arb_wrr`` were lost (an urgent SQ waited up to 5,441 cycles),
       and it was not taken. Parking in fetch order per kind would keep both, and has not been built.
       ``top_disable_full`` therefore fills every tag with Flush and Write Zeroes commands.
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
     - The drain design for chunks of any number of segments relies on kh_ptrwalk keeping each chunk together on the
       segment channel. It was reviewed from its design note (DR2-1 to DR2-7 in doc/design_review.rst) and is covered
       by ``dmard`` and ``top_sgl_short``, but it has not been model-checked.
   * - kh_sqarb
     - An SQ whose CQ has no credit is retried every 64 cycles, so the unit's clock stays on while a CQ is full.
   * - kh_pm
     - A drain raises its reset event after every unit has been idle for 20 cycles. The count covers the 16 cycles
       in which kh_media may still act on a cancel that kh_cmdctx took (DR3-4), a bound that kh_nvme asserts, and
       was not derived for any other unit. No top-level test makes kh_media act on a cancel in the last cycles of a
       drain, so the case is covered by reasoning and by the cycle model of ``pm`` only.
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
     - A tag of a cancelled Write or DSM waits in a fence until kh_pi and kh_buf have each been idle as whole units,
       so under steady traffic it can be kept out of the pool until a pause (TR-2).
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
     - The probes at the end of kh_nvme read internal signals of kh_ptrwalk, kh_dmard, kh_dmawr, kh_regs and
       kh_sqarb by name, and compare the walker state with its encoding (4 for the list load, 5 for the chunk
       wait). A renamed signal stops the top-level build, but a new encoding would move cycles between causes
       without an error. The R mapping needs a fixed host read latency, and puts every idle R cycle in
       ``other`` without one. The doorbell assertion has not been run against a planted fault.
   * - kh_buf
     - The bank of a beat is taken from address bits 4:0 and the metadata rows are sized for 128 slots, whatever
       ``Cfg.banks`` and ``Cfg.slots`` say. A configuration with fewer than 32 banks puts beats on banks that do not
       exist (the crossbar's target assertion fails in ``top_io_basic`` at 4 banks), so the layout size keeps 32
       banks of 256 rows.
   * - Layout size
     - The width warnings of the layout size (a queue ID, tag or slot field wider than its table index) are waived
       as a group in ``rtl/lint/verilator_small.vlt`` and were not reviewed site by site, so an index that could
       exceed its table at that size would not be reported.
   * - Layout size
     - ``io_basic`` at the layout size with seed 1 stops in cycle 0, during the first reset, on the address
       assertion of ``kh_sram_sp`` in ``u_sqarb.u_cfg_ram`` (5 entries) (``top_io_basic_small``).
       ``top_io_basic_small_seed2`` and seed 3 pass that point. The assertion has no reset term and the RAM address is narrower than the
       queue ID at that size, so a random initial value before the reset is the likely trigger, but the cause was
       not found.
