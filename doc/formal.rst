Formal proofs
=============

``make formal`` proves a handful of invariants that simulation reaches only by chance: exclusive slot ownership,
tags that are neither lost nor duplicated, write responses before host done, CQ space before a completion is
reserved, grant bounds and the drain of the completion engine. Each proof is a SymbiYosys task in ``dv/formal``. Its
wrapper instantiates one unit at a reduced configuration, drives the inputs freely
within the assumptions listed below, keeps a small model of what the unit's neighbours hold, and checks immediate
assertions over the unit's ports and that model. Yosys reads the RTL with ``read_slang -DSYNTHESIS -DFORMAL``, so
the concurrent assertions of the RTL are left out of the proofs. The reduced configuration is defined once, in
``dv/formal/fv_pkg.sv``, and each wrapper sets only its tag pool and walkers through ``fv_pkg::fv_cfg``.

Every property also has a concurrent SVA twin in the assertion section at the end of the unit, in a block headed
"twins of the formal proof". The twins run in every Verilator test that instantiates the unit, at full size.
Where k-induction needs an invariant of the unit's own state, the unit carries it as an immediate assertion in a
``FORMAL`` block at its end.

Running
-------

::

    make formal
    make formal PROOFS='buf_alloc cmdctx_tags'

The runner ``dv/formal/run_formal.py`` starts the proofs four at a time (``KH_FORMAL_JOBS``), prints a line as
each one starts and ends, and then one line per property with its result:

* ``proved (unbounded)`` for a proof by k-induction or PDR;
* ``holds to depth N (bounded)`` for a bounded model check of N steps from reset;
* ``equivalent`` or ``not equivalent (as listed)`` for a mutant equivalence check that agrees with the mutant
  table;
* ``FAIL``, ``ERROR``, ``UNKNOWN`` or ``TIMEOUT`` otherwise.

The target fails on any of the last, unless the proof is listed by name (for example
``cpl``) in the failing-tests table of ``doc/known_issues.rst``, in which case it is reported apart as a known
issue. An sby proof that runs past ``KH_FORMAL_TIMEOUT`` seconds (1,200 unless you set it), or an eqy check
past ``KH_EQY_TIMEOUT`` seconds (1,800), is a time-out. The eqy checks start first. Logs,
counterexample traces and the sby work folders are kept in ``BUILD_DIR/formal``. When ``abc bmc3`` finds a
failure, yosys-witness fails to convert its trace for these designs, so the runner reports the failing step and
you get the trace by running the task again with ``smtbmc yices`` as its engine. You need ``sby``, ``eqy``, Yosys
with ``read_slang``, ``yosys-abc`` and Yices (``yices-smt2``) on your ``PATH``. The runner checks for them and
fails if one is missing.

Properties
----------

=================  ==================  ================================================================================
Proof              Property            Statement
=================  ==================  ================================================================================
``buf_alloc``      ``alloc_free``      An allocation of kh_buf_alloc hands out only a slot in the FREE state that is
                                       not the slot held for port 0.
``buf_alloc``      ``resv_free``       The slot held for port 0 is a real slot in the FREE state, so no command owns
                                       it until port 0 claims it.
``buf_alloc``      ``owner_held``      A slot keeps the tag it was allocated or claimed with until it is freed, so no
                                       slot is owned by two commands. Both owner register files hold that tag for
                                       every slot in use.
``buf_alloc``      ``owner_read``      The firmware readback of a slot that was in use when it was read returns the
                                       tag the slot was allocated or claimed with.
``buf_alloc``      ``class_count``     The read, write and firmware counts equal the owned slots of each class and stay
                                       within their caps, with the held slot counted against the write cap.
``buf_alloc``      ``free_owner``      A free is carried out only on a slot in use and only for the tag that the slot
                                       was allocated or claimed with.
``buf_alloc``      ``free_map``,       Helpers in kh_buf_alloc: the free map and the held slot are disjoint and
                   ``slot_sum``,       together match the FREE states, the counts, the held slot and the free slots
                   ``cand_range``,     add up to the slot count, the candidate and the held slot are real slots, and
                   ``resv_range``,     no slot has the unused state code 7, and the two owner copies agree on every
                   ``state_range``,    slot in use.
                   ``owner_copies``
``cmdctx_tags``    ``tag_place``       Every tag of kh_cmdctx_tags is in exactly one place: the free vector, the offer
                                       register, one of the three fence steps, or a command.
``cmdctx_tags``    ``offer_free``      An offered tag is of its kind (admin or I/O), held by no command and not fenced.
``cmdctx_tags``    ``fence_order``     A tag returned with the cancelled-Write mark stays fenced until idle inputs of
                                       kh_pi, kh_buf and the fill queue have been seen in that order, each in a cycle
                                       at or after the one before, starting the cycle after the return.
``cmdctx_tags``    ``offer_bound``     A kind that has a tag neither held nor fenced offers one after at most one idle
                                       cycle, so no tag is lost.
``cmdctx_tags``    ``fence_bound``     A fenced tag leaves the fence after at most three cycles in which all three idle
                                       inputs are high.
``cpl``            ``tag_once``        kh_cpl returns on ``tag_ret_o`` only a staged tag, and each staged tag once.
``cpl``            ``sq_once``         Each return on ``sq_ret_o`` belongs to a staged entry of its SQ, one return per
                                       entry. A tag can be staged again before the SQ return of its last use.
``cpl``            ``cq_space``        A tail reservation on ``cq_tail_wr_o`` takes at least one entry and no more than
                                       the host has released, judged against the pointer file's head at that cycle.
``cpl``            ``aw_resv``         Each completion AW of a CQ starts at the beat of the next reservation of that
                                       CQ and has the beat count of its entries, so a burst writes only reserved
                                       entries.
``cpl_post``       ``drain_bound``     With every consumer and the host taking each transfer at once, kh_cpl_post
                                       writes, answers and returns every burst, and drops ``busy_o``, within 20
                                       cycles of the last burst it was given.
``dmawr_trk``      ``done_after_b``    kh_dmawr_trk reports host done for a command only after its end mark, with every
                                       counted burst issued and every issued burst answered on B.
``dmawr_trk``      ``evt_live``        Every event names a command that is live.
``dmawr_trk``      ``idx_free``        A burst index is offered only while no burst holds it.
``dmawr_trk``      ``inv_*``           Helpers for k-induction in the wrapper: the unit's trackers, tags, counts, end
                                       and error bits, burst map and event register agree with the wrapper's model of
                                       every command, with a done event that waits in the event register counted as
                                       its command's holder. They read the unit through hierarchical names and have
                                       no SVA twin, because they relate the unit to the wrapper's model.
``rr_arb_n5``,     ``grant_bound``     In kh_rr_arb, a request that stays up is granted before N grants to others.
``rr_arb_n8``
``rr_arb_n5``,     ``grant_valid``     The grant is one-hot, requested, and present whenever a request is.
``rr_arb_n8``
=================  ==================  ================================================================================

The ``cq_space`` and ``aw_resv`` pair is the CQ overwrite property: a reservation never passes the host's head,
and every entry written belongs to a reservation. ``done_after_b`` is the ordering property on the kh_dmawr side.
kh_cmdctx forms a completion only after the host-done event, and that step is not part of any proof.

SVA twins
---------

======================  =================================================================================
Unit                    Twin
======================  =================================================================================
kh_buf_alloc            A slot in use keeps its owner entry until it is freed, the two owner copies agree
                        on every slot in use, only the owner tag in the table frees a slot, the slot
                        held for port 0 stays FREE, and no allocation takes it. ``alloc_free``, the free
                        map and the counts with the held slot were already asserted there.
kh_cmdctx_tags          The offered tag is not also in the free vector, a free tag is offered in the
                        next cycle, the fence steps are disjoint and each waits for its idle input, a
                        marked return enters the first step, and a fenced tag leaves after three
                        cycles of an idle path. The unit cannot see which tags commands hold, so the
                        twin of ``tag_place`` covers the free vector, the offer and the fence only.
kh_cpl                  A model of the staged tags checks that each return names a staged tag, on both
                        return channels, and a burst in G4 is sized against the last tail reserved for
                        its CQ.
kh_cpl_post             ``busy_o`` is low once 20 cycles have passed since the last burst, B or dropped
                        completion in which no AW, W or output was refused and the host did not hold
                        back the B of an open burst. The count restarts on each B, because one B starts
                        the return of at most eight entries while up to 16 bursts wait for theirs. At
                        the wrapper's sizes, with a host and consumers that never stall, this count
                        never exceeds the proof's count from the last burst, so the proof covers the
                        twin in that setting only.
kh_dmawr_trk            A count of issued and unanswered bursts per tracker is zero at host done.
kh_rr_arb               A count per request of the grants taken by others stays below N.
======================  =================================================================================

Sizes and assumptions
---------------------

The sizes keep at least two of everything that is arbitrated or tracked, so that requests can meet. The
assumptions describe what the unit's neighbours guarantee. Each one is the subject of another proof or of the
neighbour's own assertions.

``buf_alloc``
    Four slots and one walker, caps of 3, 3 and 1 with a walker reserve of 2, five clients. These caps are set
    in the proof's own configuration, because ``kh_buffer_cfg`` covers 16 slots and more, and they meet the
    checks of kh_buf_alloc at elaboration. Clients name slots below four, because the slot field is wider than the
    table, and the firmware readback names a slot below four. The media allocation client only allocates read
    slots, as in kh_buf. Port 0 raises ``claim_i`` only while a slot is held for it and not during a clear, with
    any tag. Every other input, including ``clr_i`` and the reset, is free. The proof reads the owner register
    files of the unit through hierarchical names, which exist because the four-entry files are flops.

``cmdctx_tags``
    Six tags, two of them for admin. A tag is taken only while it is offered, nothing is taken during a clear,
    and only a tag that a command holds is returned. The last one is what ``tag_once`` proves for kh_cpl. The
    cancelled-Write mark names an I/O tag that a command holds, never during a clear and never in the cycle in
    which that tag is returned, because the retire stage marks a tag before kh_cpl can return it. The three idle
    inputs are free. The wrapper reads the free and fence vectors of the pool by hierarchical name, which
    ``tag_place`` and the bounds need.

``cpl``
    Two CQs of two to four entries in page 0, four tags, bursts of up to two entries. The firmware window only
    writes RESUME. kh_cmdctx sends a tag again only after kh_cpl has returned it on ``tag_ret_o`` (the SQ return
of its last use may still wait), and only for a created CQ. A CQ is
    created once per clear and never deleted. The host moves a head only within the reserved entries, as the
    doorbell check in kh_regs allows, and ``cq_room_i`` is registered from the next pointers as in kh_regs. The
    host answers B only after a burst's AW and last W, in AW order for each AWID, with OKAY or SLVERR, and holds
    AW ready low while eight AWs wait for their W. Payload fields (DW0, CID, status, SQHD, stamps, base address)
    are tied to zero because no property reads them. The register-file macro that ``kh_rf_1r1w`` uses for the 32
    burst entries is modelled by ``dv/formal/fv_fakeregfile_32x46.sv``, which holds its read data between reads,
    where the simulation model scrambles it, so the proof does not show that no read data is used late.

``cpl_post``
    kh_cpl_post alone with four tags, four burst entries and bursts of up to two entries. kh_cpl gives a burst
    only while the queue has room, with a free burst entry and within the 4 KiB page. AW, W and every output are
    always ready, and the host answers each burst with OKAY in the cycle after its AW and last W are in, in AW
    order. Reset is applied only at the start. Entry fields are tied to zero, and so is the input that returns a
    completion dropped at intake, so the bound does not cover such returns. This is the part of the kh_cpl drain
    that must finish on its own: during a drain kh_cpl grants nothing, and the bursts already given to
    kh_cpl_post complete with their returns. A bound of 12 cycles fails at step 16, so 20 is close to tight.

``dmawr_trk``
    Two trackers, two burst indices, two commands, up to three bursts per segment. The planner opens a tracker
    with ``free_id_o`` for a command that is not live, adds segments only to a live tracker before its end mark,
    takes a burst index only while one is offered and bursts remain counted, drops no more bursts than remain
    counted, and moves nothing during a clear. A write response names a burst index in use.

``rr_arb_n5``, ``rr_arb_n8``
    Five and eight requesters. Requests and ``advance_i`` are free.

Every wrapper starts in reset and lets reset return at any later cycle.

Results
-------

The first five rows come from ``make formal PROOFS=<proof>``, one proof at a time, on a shared machine with a
load average of about 25, after the wrappers took their configuration from ``fv_pkg``. The ``rr_arb`` and eqy rows
come from an earlier ``make formal`` with three proofs at a time (``KH_FORMAL_JOBS=3``), and the whole target was
not run again since. Earlier runs under heavier load took up to 434 s in total.

===============  ================  ======================  ========
Proof            Engine            Result                  Time
===============  ================  ======================  ========
``buf_alloc``    smtbmc yices      proved (k-induction,    10 s
                                   depth 6)
``cmdctx_tags``  abc pdr           proved                  5 s
``cpl``          abc bmc3          holds to depth 20       29 s
``cpl_post``     abc bmc3          holds to depth 26       16 s
``dmawr_trk``    smtbmc yices      proved (k-induction,    13 s
                                   depth 8)
``rr_arb_n5``    abc pdr           proved                  2 s
``rr_arb_n8``    abc pdr           proved                  1 s
``eqy_M013``     eqy, smtbmc       not equivalent, as      158 s
                 yices             the table lists
whole target                                               193 s
===============  ================  ======================  ========

The whole-target time was measured before ``cpl`` went from depth 18 to 20, and before ``dmawr_trk`` moved to
k-induction.

``buf_alloc`` was run again alone on the RTL with the owner register files (``make formal PROOFS=buf_alloc``). It
proved every property by k-induction at depth 6 in 21 s, with other builds running on the machine.

The eqy check is the longest. In a run of ``bash dv/mutants/eqy_row.sh M013`` alone, the sby preparation of the
grouped partition took 60 s, each solver step about 11 s, and the counterexample came at step 2, in 132 s in
all. In CI it runs beside the top-level tests, at low priority, and took 348 s in one run, more than 600 s in
another and 494 s in the latest, which is why it starts first and has a limit of its own.

Two proofs are bounded. ``cpl_post`` holds to depth 26, which lets the last of four bursts be given as late as
step 6 and still be checked 20 cycles on. ``cpl`` holds to depth 20. A cover run of the same wrapper (smtbmc with
yices, outside ``make formal``) reaches the first tag return at step 19, so the depth covers the first round trip
of a tag and not its reuse. Each step of ``cpl`` past 17 costs two to four times the solver time of the one before
(13 s at step 18, 22 s at step 19 and 60 s at step 20 in one run of ``abc bmc3`` to depth 28, which was stopped
there), so the depth of about 36 that a reuse needs is far outside the time budget of CI. The following were tried
outside ``make formal`` and did not close:

* k-induction (smtbmc yices, depth 6) fails its induction step at once on ``tag_once``, because the wrapper's set
  of staged tags is not tied to the unit's own tables (the staging RAM, the four register files, the per-CQ
  pending lists and the burst table of kh_cpl_post). Invariants that tie them were not written.
* ``abc pdr`` ran for 15 minutes, reaching frame 22, without a result, and was stopped by its time limit.
* A variant of the wrapper with a host and neighbours that never stall and no reset, clear, drain or resume after
  the first cycle was given a cover of the second return of tag 0. The cover was not reached by step 23, and step 23
  alone took 5.5 minutes, so this variant was not kept.

``dmawr_trk`` is proved by k-induction at depth 8, so every interleaving of two commands over any number of
segments and bursts is covered at the wrapper's size, with at most seven bursts of a command counted and not yet
issued, as the wrapper assumes. The induction needs the wrapper's ``inv_*`` helpers, which tie its model
of the commands to the trackers, burst map and event register of the unit. A copy of kh_dmawr_trk that raises host done
while one burst is still counted fails the proof in its base case at step 3 (run by hand, not part of
``make formal``).

Not proved
----------

The drain bound is proved for kh_cpl_post with a host and consumers that never stall, not for kh_cpl as a whole
and not with backpressure, where no bound exists. The link from host done in kh_cmdctx to the completion request
in kh_cpl is covered by simulation only.

The ``cmdctx_tags`` proof takes the three idle inputs as given. That they are low whenever a chunk end of an old
use is still in kh_pi, kh_buf or a fill queue, so that the fence is long enough, is checked only in simulation
(``top_stale_fill``). In the ``buf_alloc`` proof port 0 claims with any tag, and the check that a chunk header
names a tag that is not free in the pool is an assertion of kh_nvme, not part of a proof.

Mutant equivalence
------------------

``dv/mutants/eqy_row.sh`` applies one row of the mutant table to a copy of its file and runs eqy on the mutated
module against the original at the ports, with every net in one partition and the sby strategy (k-induction,
depth 8). A module with a wrapper ``dv/mutants/eqy_<module>.sv`` is compared at the wrapper's reduced size. The
kh_cpl_post wrapper has four tags, bursts of up to two entries and four burst slots, and ties the entry fields
and the stamp, which only pass through to W data and events, to zero. eqy's default partitioning made about 7,000
partitions of kh_cpl_post and did not finish within ten minutes, which is why everything is grouped.

``make formal`` runs the rows listed in ``dv/mutants/eqy.txt`` and checks the verdict against the table. A row
whose waiver names the eqy check must come out equivalent, and a row without a waiver must not.

Row M013 (``busy_o`` of kh_cpl_post with ``||`` turned into ``&&``) was waived as equivalent by reasoning. eqy
finds a base-case counterexample on ``busy_o`` at the kh_cpl_post ports, so the mutant is not equivalent there.
In the cycle after a burst descriptor is queued and before its walk starts, the original ``busy_o`` is high and
the mutant's is low. The waiver is replaced by the test ``cpl_post_busy``, which checks ``busy_o`` of kh_cpl_post
against the work it holds and kills the mutant. The old waiver argued that the CQ mask bits hide the difference
at the kh_cpl ports, which would explain why the ``cpl`` test did not catch it. That argument was not proved.
