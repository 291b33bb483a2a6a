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
top_host_ooo                 With backpressure on every channel and bus master enable
                             dropped at times, a Flush completes with success before
                             its media request is sent, and its request then comes
                             later under another tag (SQ 2 CID 316, request tag 334).
                             The cause, in the single-request path of kh_media or the
                             phase tracking of kh_cmdctx, has not been found.
top_host_ooo_lean            The same Flush fault in the lean build (SQ 2 CID 82).
===========================  ==========================================================

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 480 MHz at the ASAP7 slow corner
     - Missed in four units, measured unit by unit before placement by ``make synth`` (one attempt):
       kh_buf -1248.8 ps (a tag-indexed cancel lookup and the slot allocator feed port 0's ready in one cycle),
       kh_regs -545.8 ps (the CQ free-space read port: a 129-way select, a compare and a three-input add between
       ports), kh_dmard -297.7 ps (its segment ready depends on the offered walker's stream lookup) and kh_cmdctx
       -236.2 ps (the entry take path into sqe_ready_o). kh_ptrwalk and kh_media were not timed, the whole design
       did not finish synthesis in 40 minutes, and the lean build was not synthesized.
   * - Place and route, and the gate-level checks of a release
     - Not run: ``make pnr`` has never run, and neither the netlist top-level test nor the Icarus run from unknown
       values has been done.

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
   * - Top-level tests of some scenarios
     - No top-level test covers the SQ fetch SLVERR halt, the RESUME of a halted CQ, shutdown, quiesce by the
       firmware bit, ``dft_test_en_i``, the buffer slave's SLVERR cases, or stale-epoch refusals. A completion
       for a CQ that does not exist, and an interrupt event for a vector above 128, are checked in the ``cpl``
       and ``irq`` unit tests only, because the queue checks of window 0 keep both from happening at the top
       level. Each top-level test runs on one seed only.
   * - Module size
     - kh_ptrwalk_walker (about 1,150 lines), kh_dmard (about 930) and kh_media (about 660) are not split at about
       600 lines of logic.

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

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - kh_dmard
     - The drain starts a chunk only when all its segments are queued, and each stream queues 8. A chunk of more
       than 8 segments (an SGL with many short descriptors) can deadlock when every stream holds one. No test
       reaches it.
   * - kh_ptrwalk
     - While one walker holds the buffer-to-host segment channel inside a chunk and waits for a list read, the other
       walkers' end marks wait too (about 1,000 cycles seen with one descriptor per SGL segment).
   * - kh_sqarb
     - An SQ whose CQ has no credit is retried every 64 cycles, so the unit's clock stays on while a CQ is full.
   * - kh_cpl
     - After a CQ write error, the entries reserved by the failed burst are never written. If firmware writes
       RESUME instead of resetting the controller, the later entries of that CQ are posted behind a gap that the
       host cannot pass, which is why the specification leaves the CQ unusable until a controller reset.
   * - kh_cmdctx
     - The enable epoch is 8 bits, so a stale operation from exactly 256 clears earlier would be accepted. An abort of
       an admin command is reported as not aborted, so firmware must abort admin commands itself.
   * - kh_media
     - A fill that arrives after a cancelled Write has reported done would be counted for a new command if its tag
       had already been reused. No handshake excludes it, although the window is far shorter than a completion.
   * - Idle cause probes
     - The probes at the end of kh_nvme read internal signals of kh_ptrwalk, kh_dmard, kh_dmawr, kh_regs and
       kh_sqarb by name, and compare the walker state with its encoding (4 for the list load, 5 for the chunk
       wait). A renamed signal stops the top-level build, but a new encoding would move cycles between causes
       without an error. The R mapping needs a fixed host read latency, and puts every idle R cycle in
       ``other`` without one. The doorbell assertion has not been run against a planted fault.
   * - Mutants
     - Row M019 of ``dv/mutants/table.tsv`` is waived as equivalent by reasoning, not by an eqy or mcy proof.
