Known issues
============

Every test, target or feature that is known to fail or to be missing is listed here, with its reason. The first
table names failing tests as they appear in ``dv/tests.txt`` (add ``[default]`` or ``[lean]`` to name one build
only). ``make test`` still runs these tests, reports them apart and does not fail on them. The figures were measured
by ``make test`` unless another target is named.

Failing tests
-------------

===========================  ==========================================================
Test                         Reason
===========================  ==========================================================
top_buf_slverr[default]      With Reads and Writes running, the firmware's beat read
                             of its slot stays busy through the test's 100 polls of
                             OP_STATUS, so the staging words read 0 and the slot free
                             that follows is refused. Firmware takes port 3 only in a
                             cycle with no back-end read waiting, so its access has
                             no bound under back-end traffic. The test passed on the
                             RTL before this release's kh_dmard and kh_buf changes,
                             which raise the back end's read rate. The lean build
                             passes.
top_cmd_rate                 4 KiB Writes complete one command per 132.0 host R cycles
                             not held back, against one per 128. The R channel is
                             busy on 98.8% of those cycles, because each command
                             needs its 64-byte SQ entry on that channel as well as
                             its 128 payload beats, so the bus allows one command per
                             130 cycles at best. 512-byte Reads and Writes pass at one
                             command per 45.8 cycles.
top_cmd_rate_lean            4 KiB Writes at one command per 132.1 cycles, for the
                             same reason.
===========================  ==========================================================

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - One command per 128 cycles on 4 KiB Writes
     - Missed in ``top_cmd_rate`` (``make test``): one per 132.0 cycles, because the SQ entries share the host R
       channel with the payload. The command path itself sustains one command per 45.8 cycles on 512-byte commands.
   * - 480 MHz at the ASAP7 slow corner
     - Not measured on the whole design. ``make synth`` now synthesizes the units apart and times the stitched
       design in one OpenSTA run, and that run has not reached the stitched timing on this machine (see
       doc/synthesis.rst). Units timed alone by ``make synth`` with the area script on the current RTL: kh_buf
       -331.7 ps (640 failing ends, all from ``clr_i`` under the port budget), kh_ptrwalk -325.4 ps (host R data
       into the walkers' held entries), kh_cmdctx -262.9 ps (``clr_i`` to ``sqe_ready_o``), kh_regs -220.1 ps (52
       failing ends, between ports) and kh_dmard +37.1 ps. The figures before this release's changes were kh_buf
       -1248.8 ps, kh_regs -545.8 ps and kh_dmard -297.7 ps. kh_media and the lean build have no figures. kh_buf and
       kh_regs had one round of changes each (the registered reads and the held write slot, then the registered
       cancel lookup and the review cases), and kh_cmdctx and kh_ptrwalk none.
   * - Place and route, and the gate-level checks of a release
     - Not run: ``make pnr`` has never run, and neither the netlist top-level test nor the Icarus run from unknown
       values has been done.
   * - CI within about half an hour
     - Missed. In one run of ``.ci/run`` on 8 cores, ``make test`` alone took 2,418 s, and lint, elab and formal
       add about 400 s (doc/build.rst). The top-level tests with the longest random traffic and their extra seeds
       set the time. Lint, elab and formal now run in the background of ``make test``, and the runner starts the
       tests by their last time, but no run of ``.ci/run`` has timed these changes.
   * - Cover point ``error.list_read_slverr`` in the lean build
     - Not seen in the last measured run, in which the coverage file of ``top_prp_list_error_lean``, the test that
       injects this error, was lost when the run was stopped. The default build hits it.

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
       Reads carry payload on 90.03% of open host W cycles in both builds (17,126 beats over 19,023 cycles). Of
       the open W cycles, 8.9% wait for a ready chunk from kh_media and 0.7% are realignment bubbles. Writes
       reach 95.0% in the default build and 96.3% in the lean build. Their largest remaining cause is a read
       tag shortage while the kh_dmard drain waits for the burst at the head of its chunk (4.1% and 2.4% of
       open R cycles). Each figure comes from one seed.

Weaknesses found by reasoning or by probes
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Tag use under mixed traffic
     - With Reads and Writes mixed, a probe run saw the block stop taking new entries at 216 commands in flight with
       the host's AW channel held off, and at 152 with the back end at 120 µs, far below the 504 I/O tags. The cause
       was not looked for. ``top_disable_full`` therefore fills every tag with Flush and Write Zeroes commands.
   * - kh_ptrwalk
     - A chunk that needs more SGL descriptors than a walker may hold (data blocks shorter than about 1 KiB with one
       per segment, or a chunk spread over more than about 4 segments) is opened before all of them are read. The
       walker then holds its segment channel through each further list read. Toward the buffer the other walkers
       wait with it, and toward the host their end marks pass but their chunks wait.
   * - kh_ptrwalk
     - ``rd_chunk_ready_o`` depends on the offered chunk's walker and tag, and ``walk_job_ready_o`` on
       ``pm_ctl_i.drain``, so these readies are not from the unit's own flops alone. A skid buffer on the ready
       chunks would delay them by a cycle against the 4-cycle window in which a stopping walker still takes its
       chunks, which has not been worked through.
   * - kh_ptrwalk
     - In the lean build the SGL logic of the walker is elaborated and tied off by ``Cfg.sgl_en``, not left out by
       a generate block, so synthesis removes it only by constant propagation.
   * - kh_dmard
     - The drain design for chunks of any number of segments relies on kh_ptrwalk keeping each chunk together on the
       segment channel. It was reviewed from its design note (DR2-1 to DR2-7 in doc/design_review.rst) and is covered
       by ``dmard`` and ``top_sgl_short``, but it has not been model-checked.
   * - kh_sqarb
     - An SQ whose CQ has no credit is retried every 64 cycles, so the unit's clock stays on while a CQ is full.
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
     - A free in kh_buf_alloc checks the slot's state but not its owner tag, so a client that names a wrong slot
       in the MEDIA or READY state frees another command's slot. The ``buf_alloc`` proof leaves client behaviour
       free and shows only that a held slot keeps its owner until some free.
   * - kh_cmdctx
     - ``sqe_ready_o`` and ``evt_ready_o`` still depend on ``clr_i`` and on the lookup and tag state in the same
       cycle. ``clr_o`` of kh_pm is already a flop, so the path starts at a flop at the top level.
   * - kh_cmdctx
     - A tag of a cancelled Write or DSM waits in a fence until kh_pi and kh_buf have each been idle as whole units,
       so under steady traffic it can be kept out of the pool until a pause (TR-2).
   * - kh_cmdctx
     - An abort of an admin command is reported as not aborted, so firmware must abort admin commands itself.
   * - kh_cmdctx
     - The unit relies on every error event of a command arriving before that command's last done event, and does
       not check it. The unit documents of kh_media and kh_dmawr state this order; those of kh_pi, kh_buf,
       kh_ptrwalk and kh_dmard do not, and no top-level check looks for a late error.
   * - kh_ptrwalk
     - A walker that stops on an error sends its end mark without waiting for its error event to be taken, so the
       event can reach kh_cmdctx after the end mark (3 cycles later in the ``ptrwalk_seed2`` run). At the top level
       the host phase's done event follows the end mark only after it has passed kh_dmard or kh_dmawr and every
       issued burst has its response, so the error should come first, but nothing enforces it. If kh_cmdctx's
       event intake stalled for that long, the command would complete without its error.
   * - kh_buf
     - Firmware beat commands share ports 2 and 3 with the back end at strictly lower priority, so a firmware access
       waits as long as back-end accesses keep coming, with no bound (``top_buf_slverr``).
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
