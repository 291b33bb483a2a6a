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
top_perf_seq                 128 KiB sequential Reads carry payload on 85.1% and Writes
                             on 85.7% of host data-bus cycles, against 90%.

top_host_ooo                 With backpressure on every channel and bus master enable
                             dropped at times, a Flush completes with success before
                             its media request is sent, and its request then comes
                             later under another tag (SQ 2 CID 316, request tag 334).
                             The cause, in the single-request path of kh_media or the
                             phase tracking of kh_cmdctx, has not been found.
top_host_ooo_lean            The same Flush fault in the lean build (SQ 2 CID 82).
top_perf_seq                 128 KiB sequential Reads carry payload on 85.1% of host
                             data-bus cycles, against 90%. Writes reach 91.8%.
top_perf_seq_lean            85.1% for Reads and 85.1% for Writes, against 90%.
===========================  ==========================================================

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 90% payload on 128 KiB sequential reads and writes
     - Missed for Reads: 85.1% in ``top_perf_seq`` (``make test``), while Writes reach 91.8%. The lean build's
       figures (``top_perf_seq_lean``) were last measured before the kh_dmard drain change. The 4 KiB random read
       target is met at 99.3%.
   * - 480 MHz at the ASAP7 slow corner
     - Missed in four units, measured unit by unit before placement by ``make synth`` (one attempt):
       kh_buf -1248.8 ps (a tag-indexed cancel lookup and the slot allocator feed port 0's ready in one cycle),
       kh_regs -545.8 ps (the CQ free-space read port: a 129-way select, a compare and a three-input add between
       ports), kh_dmard -297.7 ps (its segment ready depended on the offered walker's stream lookup) and kh_cmdctx
       -236.2 ps (the entry take path into sqe_ready_o). kh_dmard now takes segments through a skid buffer, so
       ``seg_ready_o`` comes from a flop, and ``make synth SYNTH_TOPS=kh_dmard`` then gave +98.3 ps with no failing
       endpoint (speed mapping, where the earlier run used area mapping). The kh_dmard row of doc/synthesis.rst
       still gives the earlier run. kh_ptrwalk and kh_media were not timed, the whole design did not finish
       synthesis in 40 minutes, and the lean build was not synthesized.
   * - Place and route, and the gate-level checks of a release
     - Not run: ``make pnr`` has never run, and neither the netlist top-level test nor the Icarus run from unknown
       values has been done.
   * - CI within about half an hour
     - Not shown: the whole of ``.ci/run`` has not been timed with coverage builds, the new scheduling and the shared
       compiler cache. The targets timed one by one on a loaded machine are listed in doc/build.rst.
   * - Cover point ``error.internal`` in the default build
     - Never hit. No completion with Internal Error was seen; the unknown media code of top_media_errors does not produce it in these runs.
   * - Cover point ``error.sgl_length`` in the default build
     - Never hit in the last ``make coverage`` run, in which top_cover_sgl hung on that case. The test now passes,
       but coverage has not been measured again.
   * - Cover point ``error.sgl_type`` in the default build
     - Never hit in the last ``make coverage`` run, in which top_cover_sgl and top_cover_sgl_reserved hung on those
       cases. Both tests now pass, but coverage has not been measured again.
   * - Cover point ``error.fetch_slverr`` in the default build
     - Never hit. No test answers an SQ fetch with SLVERR (the queue halt is not tested at the top level).
   * - Cover point ``error.data_read_slverr`` in the default build
     - Never hit. No top-level test injects SLVERR on a data read.
   * - Cover point ``error.data_write_slverr`` in the default build
     - Never hit. No top-level test injects SLVERR on a data write.
   * - Cover point ``error.cq_write_slverr`` in the default build
     - Never hit. No test answers a CQ write with SLVERR (the queue halt is not tested at the top level).
   * - Cover point ``cpl.merge_5`` in the default build
     - Never hit. No test has led kh_cpl to merge that many entries into one CQ burst.
   * - Cover point ``cpl.merge_6`` in the default build
     - Never hit. No test has led kh_cpl to merge that many entries into one CQ burst.
   * - Cover point ``cpl.merge_7`` in the default build
     - Never hit. No test has led kh_cpl to merge that many entries into one CQ burst.
   * - Cover point ``cpl.merge_8`` in the default build
     - Never hit. No test has led kh_cpl to merge that many entries into one CQ burst.
   * - Coverage of ``rtl/ptrwalk/`` lines in the lean build
     - 87.2% (95 of 109 points). The SGL code of kh_ptrwalk_walker is elaborated in the lean build but cannot run
       there, because ``Cfg.sgl_en`` ties ``sgl_mode`` low, and the exclusion file has no entries for one build.
   * - Coverage of ``rtl/ptrwalk/`` branches in the lean build
     - 86.7% (195 of 225 points), for the same reason.
   * - Cover point ``error.unrecovered_read`` in the lean build
     - Never hit. No completion with Unrecovered Read Error was seen in the lean build.
   * - Cover point ``error.fetch_slverr`` in the lean build
     - Never hit. No test answers an SQ fetch with SLVERR (the queue halt is not tested at the top level).
   * - Cover point ``error.data_read_slverr`` in the lean build
     - Never hit. No top-level test injects SLVERR on a data read.
   * - Cover point ``error.data_write_slverr`` in the lean build
     - Never hit. No top-level test injects SLVERR on a data write.
   * - Cover point ``error.cq_write_slverr`` in the lean build
     - Never hit. No test answers a CQ write with SLVERR (the queue halt is not tested at the top level).
   * - Cover point ``cpl.merge_5`` in the lean build
     - Never hit. No test has led kh_cpl to merge that many entries into one CQ burst.
   * - Cover point ``cpl.merge_6`` in the lean build
     - Never hit. No test has led kh_cpl to merge that many entries into one CQ burst.
   * - Cover point ``cpl.merge_7`` in the lean build
     - Never hit. No test has led kh_cpl to merge that many entries into one CQ burst.
   * - Cover point ``cpl.merge_8`` in the lean build
     - Never hit. No test has led kh_cpl to merge that many entries into one CQ burst.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Status
   * - Formal target
     - CI runs ``make formal`` (SymbiYosys proofs with SVA twins), which does not exist yet, so that step of CI
       fails.

   * - Coverage target
     - Every unit now runs at the top level, so CI should also run ``make coverage`` (90% of lines and branches,
       the test plan's cover points). The target does not exist. ``make formal`` exists but is not yet in CI.
   * - Top-level tests of some scenarios
     - No top-level test covers the SQ fetch SLVERR halt, the RESUME of a halted CQ, shutdown, quiesce by the
       firmware bit, ``dft_test_en_i``, the buffer slave's SLVERR cases, or stale-epoch refusals. A completion
       for a CQ that does not exist, and an interrupt event for a vector above 128, are checked in the ``cpl``
       and ``irq`` unit tests only, because the queue checks of window 0 keep both from happening at the top
       level. Each top-level test runs on one seed only.

     - No top-level test covers the SQ fetch and CQ write SLVERR halts, shutdown, quiesce by the firmware bit,
       ``dft_test_en_i``, the buffer slave's SLVERR cases, per-vector MSI-X masks and the PBA, or stale-epoch
       refusals (kh_cmdctx's unit test covers them). ``top_host_ooo`` runs on seeds 1 to 3, and every other
       top-level test on one seed only.
   * - Module size
     - kh_media (about 660 lines) is not split at about 600 lines of logic.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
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
   * - kh_dmard
     - The drain design for chunks of any number of segments relies on kh_ptrwalk keeping each chunk together on the
       segment channel. It was reviewed from its design note (DR2-1 to DR2-4 in doc/design_review.rst) and is covered
       by ``dmard`` and ``top_sgl_short``, but it has not been model-checked.
   * - kh_sqarb
     - An SQ whose CQ has no credit is retried every 64 cycles, so the unit's clock stays on while a CQ is full.
   * - kh_cpl
     - After a CQ write error, the entries reserved by the failed burst are never written. If firmware writes
       RESUME instead of resetting the controller, the later entries of that CQ are posted behind a gap that the
       host cannot pass, which is why the specification leaves the CQ unusable until a controller reset.
   * - kh_cmdctx
     - An abort of an admin command is reported as not aborted, so firmware must abort admin commands itself. A tag
       of a cancelled Write or DSM waits in a fence until kh_pi and kh_buf have each been idle, whole unit, so under
       steady traffic it can be kept out of the pool until a pause.
   * - Mutants
     - Row M019 of ``dv/mutants/table.tsv`` is waived as equivalent by reasoning, not by an eqy or mcy proof.

     - The enable epoch is 8 bits, so a stale operation from exactly 256 clears earlier would be accepted. An abort of
       an admin command is reported as not aborted, so firmware must abort admin commands itself.
   * - kh_media
     - A fill that arrives after a cancelled Write has reported done would be counted for a new command if its tag
       had already been reused. No handshake excludes it, although the window is far shorter than a completion.

   * - Mutants
     - Row M019 of ``dv/mutants/table.tsv`` is waived as equivalent by reasoning, not by an eqy or mcy proof.
   * - Formal proofs
     - ``cpl`` holds only to depth 18 and ``dmawr_trk`` only to depth 8 (``make formal``). Neither closed
       unbounded, so a fault that needs a tag to be reused in kh_cpl, or two commands to interleave over many
       bursts in kh_dmawr_trk, is not excluded by proof. The drain bound is proved only for kh_cpl_post, to depth
       26, with a host and consumers that never stall.
   * - kh_buf
     - A free in kh_buf_alloc checks the slot's state but not its owner tag, so a client that names a wrong slot
       in the MEDIA or READY state frees another command's slot. The ``buf_alloc`` proof leaves client behaviour
       free and shows only that a held slot keeps its owner until some free.
   * - Doorbell measure
     - The doorbell target is measured from the W handshake to the rise of ``pm_clk_en_o[0]`` (1 cycle), not to
       kh_sqarb's internal request vector, which has no port.
