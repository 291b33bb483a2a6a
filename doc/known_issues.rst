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
top_perf_seq_lean            85.1% for Reads and 85.1% for Writes, against 90%.
top_cmd_rate                 4 KiB Writes complete one command per 132.9 host R cycles
                             not held back, against one per 128. The R channel is
                             busy on 99.3% of them, because each command also needs
                             its 64-byte SQ entry on that channel.
top_cmd_rate_lean            4 KiB Writes at one command per 132.1 cycles, against 128.
top_dft_test_en              With dft_test_en_i high, pm_clk_en_o reads 3FFh while
                             the block is idle. The specification defines it as the
                             units' requests, which fall when the units are idle.
top_dft_test_en_lean         The same pm_clk_en_o fault in the lean build.
top_delete_sq_parked         Completions of SQ 5 formed after the Delete SQ queue
                             operation carry SQHD 0, below the head after their own
                             entries. The delete itself waits for all ten commands.
top_delete_sq_parked_lean    The same SQHD fault in the lean build.
===========================  ==========================================================

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 90% payload on 128 KiB sequential reads and writes
     - Missed: 85.1% and 85.7% in ``top_perf_seq`` (``make test``). The 4 KiB random read target is met at 99.3%.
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
   * - Coverage and formal targets
     - Every unit now runs at the top level, so CI should also run ``make coverage`` (90% of lines and branches,
       the test plan's cover points) and ``make formal`` (SymbiYosys proofs with SVA twins). Neither target exists.
   * - Top-level tests of some scenarios
     - No top-level test covers the SQ fetch and CQ write SLVERR halts, shutdown, quiesce by the firmware bit,
       ``dft_test_en_i``, the buffer slave's SLVERR cases, per-vector MSI-X masks and the PBA, or stale-epoch
       refusals. Each top-level test runs on one seed only.
   * - Module size
     - kh_ptrwalk_walker (about 1,150 lines), kh_dmard (about 930) and kh_media (about 660) are not split at about
       600 lines of logic.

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
     - A completion for a CQ that was never created is staged forever and its tag never returns. After a CQ write
       SLVERR the reserved entries stay reserved.
   * - kh_irq
     - An interrupt event with a vector of 129 or more is dropped without a report.
   * - kh_cmdctx
     - The enable epoch is 8 bits, so a stale operation from exactly 256 clears earlier would be accepted. An abort of
       an admin command is reported as not aborted, so firmware must abort admin commands itself.
   * - kh_media
     - A fill that arrives after a cancelled Write has reported done would be counted for a new command if its tag
       had already been reused. No handshake excludes it, although the window is far shorter than a completion.
   * - Mutants
     - Row M019 of ``dv/mutants/table.tsv`` is waived as equivalent by reasoning, not by an eqy or mcy proof.
   * - Doorbell measure
     - The doorbell target is measured from the W handshake to the rise of ``pm_clk_en_o[0]`` (1 cycle), not to
       kh_sqarb's internal request vector, which has no port.
