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
top_perf_seq                 128 KiB sequential Reads carry payload on 85.1% and Writes
                             on 85.7% of host data-bus cycles, against 90%.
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
     - Missed: 85.1% and 85.7% in ``top_perf_seq`` (``make test``). The 4 KiB random read target is met at 99.3%.
   * - 480 MHz at the ASAP7 slow corner
     - Not yet measured on the whole design: the stitched run of ``make synth`` had not finished (see
       doc/synthesis.rst). After the changes, measured by ``make synth`` with the area script, kh_buf alone is at
       -331.7 ps (640 failing ends, all from ``clr_i`` under the port budget, +385.5 ps between flops) and kh_regs
       alone at -204.9 ps (52 failing ends, all between ports: ``clr_i`` to ``bar_rsp_o``, the doorbell pulse and
       the read ports toward kh_cpl, +905.6 ps between flops). The figures before the changes, measured by
       ``make synth SYNTH_TOPS=...``, were:
       kh_buf -1248.8 ps (a tag-indexed cancel lookup and the slot allocator feed port 0's ready in one cycle),
       kh_regs -545.8 ps (the CQ free-space read port: a 129-way select, a compare and a three-input add between
       ports), kh_dmard -297.7 ps (its segment ready depends on the offered walker's stream lookup) and kh_cmdctx
       -236.2 ps (the entry take path into sqe_ready_o). kh_ptrwalk and kh_media were not timed, and the lean build
       was not synthesized.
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
   * - kh_regs
     - The registered reads of the pointer file (``cq_free_q``, ``sq_rd_tail_q``, ``sq_rd_head_q``) load in every
       cycle, because kh_sqarb gives kh_regs no valid with the queue it names. The read ports toward kh_cpl
       (``cq_rd``, ``sqhd``) and the firmware view are still combinational from a port to a port. The pointer file
       (129 queues of six 16-bit pointers, 12,384 flops) is still in flops behind 129-way selects.
   * - kh_buf
     - ``slot_req_ready_o`` depends on the offered operation and on the allocator's arbitration in the same cycle,
       because a set-ready must have taken effect at the handshake. The slot held for port 0 is one slot fewer for
       read allocations when the buffer is nearly full, and the first chunk header after a clear waits about two
       cycles for it.
   * - kh_cmdctx
     - ``sqe_ready_o`` and ``evt_ready_o`` still depend on ``clr_i`` and on the lookup and tag state in the same
       cycle. ``clr_o`` of kh_pm is already a flop, so the path starts at a flop at the top level.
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
