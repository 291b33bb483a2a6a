kh_sqarb
========

kh_sqarb chooses which submission queue is fetched next, reads up to eight
entries of it from host memory in one AXI read, and hands the entries to
kh_cmdctx one at a time on one channel for admin and one for I/O entries. It also keeps the per-SQ count of commands in flight
and the per-CQ count of fetched entries that have no completion slot yet,
which limits how far it fetches ahead of a full CQ.

The unit is split into three modules: ``kh_sqarb`` (ready set, grant
pipeline, counts and the firmware window), ``kh_sqarb_arb`` (the class
rings and weights) and ``kh_sqarb_fetch`` (fetch slots, the fetch buffer
and the hand-off).

Arbitration
-----------

The request vector is registered. An SQ requests when ``sq_nonempty_i`` is
set, the SQ is created and not halted, no fetch of it is in flight, its CQ
credit is not exhausted (for the admin SQ, an admin tag is left, see
`Admin tags`_), and fetching is allowed (``fetch_en_i`` high,
``stop_fetch`` and ``drain`` low). The grant sets the SQ's fetch-in-flight bit,
which masks the SQ in the very next cycle although the registered vector
still shows it. The bit stays set until three cycles after the SQ head
write. kh_regs shows a head write in ``sq_nonempty_i`` and in every copy of
the head two cycles after it, so the SQ returns to arbitration only once
``sq_nonempty_i`` shows the new head, one cycle later than needed, and its
next grant reads the new head. A fetch whose head write never comes (a read
error, a drain or a create of its SQ) clears the bit when it ends.

The registered request vector is built from a ready set that is loaded from
``sq_nonempty_i`` only in cycles in which the unit is clocked, and that holds
zeros while fetching is not allowed. In every clocked cycle in which
``fetch_en_i`` is high, kh_pm stops fetching (``stop_fetch`` or ``drain``)
and an SQ is set in ``sq_nonempty_i``, the unit notes it in a flop.
``ready_wake_o`` is high while that flop is set and kh_pm no longer stops
fetching, and the top level wakes the unit on it. An SQ that was rung, or
woken from its sleep, while fetching was stopped therefore requests once
fetching is allowed again, even if the clock stopped in between, and needs no
further doorbell. kh_nvme asserts that the unit is clocked in the cycle after
``ready_wake_o``. The compare of all SQs is registered because a path from
``sq_nonempty_i`` to ``ready_wake_o`` has no time at the even port split. The
rise of ``fetch_en_i`` raises no wake, so an SQ rung before CSTS.RDY rises,
which the host must not do, is fetched at the next wake of the unit.

The admin SQ (qid 0) always wins when it requests. In round-robin mode every
I/O SQ sits in one ring. In weighted round-robin mode each SQ belongs to the
class given by ``prio`` at creation (0 urgent, 1 high, 2 medium, 3 low).
Urgent SQs are served before the weighted classes. High, medium and low are
served in that order while they have credit, one credit per grant, and all
three credits are reloaded from the weights (weight + 1) in the cycle after
no requesting class has credit left. That cycle grants nothing. Each class
has its own ``kh_rr_arb`` over all 129 queues, so a grant in one class never
moves the round-robin position of another. A grant that is cancelled later in
the pipeline has still used its class credit, so the weights hold for grants,
not for fetched entries.

The mode, the weights (``arb_set_o``) and the class of every SQ
(``sq_prio_o``) are also sent to kh_cmdctx, which applies the same order to
commands that wait there for a media context.

Fetch size
----------

A grant fetches the smallest of:

* 8 entries (``Cfg.fetch_max``),
* the arbitration burst, 2\ :sup:`AB` entries (AB = 7 means no limit),
* the entries between head and tail,
* the entries up to the end of the queue, so a fetch never wraps,
* the entries up to the next 4 KiB boundary (64 entries per page, the queue
  base being page aligned),
* for an I/O SQ, ``cq_free(cqid)`` minus the outstanding count of that CQ,
* for the admin SQ, ``Cfg.admin_tags`` (8) minus the in-flight count of the
  admin SQ.

A grant that comes to zero entries is cancelled and frees its slot. If the CQ
credit was the reason, the SQ goes to sleep (below).

Sleep on a full CQ
------------------

An SQ that finds no credit in its CQ leaves the request vector until an event
can have raised that credit. The credit of a CQ is its free count less its
outstanding count, so it rises only on these events, which wake every SQ that
sleeps on the CQ:

* a CQ head write, reported by kh_regs on ``cq_head_wr_i`` in the cycle after
  the write, when a free count named in stage C already sees it;
* a posting taken off the outstanding count (``cq_post_i``, after its delay),
  which returns credit when kh_cpl drops a completion or reports a posting
  later than its tail write;
* a failed fetch, which takes its entries back from the outstanding count. It
  wakes every sleeping SQ, because it is rare and its CQ is not compared.

A sleeping SQ is not busy, so the clock of the unit stops while a CQ is full.
``cq_wait_o`` is high while any SQ sleeps. The top level then wakes the unit on
every CQ head doorbell at decode and again in the cycle after it, and the head
write reaches the unit two cycles after decode, so the clock is on in that
cycle without relying on the hold of kh_pm. An SQ that goes to sleep in the
decode cycle raises ``cq_wait_o`` in time for the second wake, and its grant
keeps the unit busy until then. A posting keeps ``busy_o`` high through its
delay. kh_nvme asserts that the unit is clocked in every cycle in which a head
write is reported while an SQ sleeps, and in both cycles of a posting's delay.
The woken SQ requests in the cycle after the head write is reported, which is
4 cycles after the doorbell's W handshake. An SQ keeps the CQ id of its last
create in flops (``sq_cqid_q``) so that every sleeping SQ compares it with the
event in the same cycle.

An event can land after a grant sampled its credit but before the grant puts
its SQ to sleep. Each grant from stage D on therefore carries a mark that is
set by any event of its CQ, and a marked grant without credit is only cancelled,
so its SQ requests again and reads the new credit. A head write is visible to a
grant named in stage C in the same cycle, so stages D, E and F are marked. A
posting lowers the outstanding count at the end of its cycle, after stage D has
sampled it, so the same three stages are marked. A failed fetch takes its
entries back at the end of its cycle in the same way, and marks the grants in
stages D, E and F whatever their CQ. A queue configuration marks every grant
in flight from stage C on, because the CQ of the SQ may have changed under it.

Several SQs on one CQ all wake on one event. The first grant takes the credit
and the others find none and sleep again. Deleting an SQ ends its sleep, and a
create sets its CQ id and ends it too. A CQ cannot be deleted while an SQ is
bound to it, so a CQ created again under the same id never has a sleeping SQ,
and the SQs created on it start awake. A clear ends every sleep, so a
controller reset or FLR leaves no SQ asleep.

Admin tags
----------

The in-flight count of the admin SQ holds every admin entry from its fetch to
the return of its tag, so it is the count of admin tags in use plus the admin
entries fetched that have no tag yet. The admin SQ requests only while this
count is below ``Cfg.admin_tags``, and its fetch is sized to the difference.
An admin entry therefore never waits for a tag in the fetch buffer or in the
port register of kh_cmdctx while firmware holds every admin tag. The entries
stay in the SQ instead, which keeps neither unit busy and does not hold off a
quiesce.

The admin SQ leaves the request vector while no admin tag is left and returns
when the count falls. The count falls on a tag return from kh_cpl
(``sq_ret_i``), which wakes the unit, on a failed admin fetch, and on a clear.
Only one admin fetch is in flight at a time, so the count sampled in stage D
can only be too high in stage E, never too low. kh_cpl returns the tag to
kh_sqarb and kh_cmdctx through separate queues, so an admin entry fetched at
once after a return can still wait a few cycles at kh_cmdctx for the same tag.

Pipeline
--------

=======  ==============================================================
Stage    Work
=======  ==============================================================
A        arbitrate, reserve a fetch slot, set fetch-in-flight
B        read the SQ record RAM and, on ``sq_rd_qid_o``, the SQ head
         and tail
C        take the RAM output; name the CQ of the record on
         ``cq_free_qid_o``
D        size limits from head, tail, queue end, page and burst; sample
         the CQ's outstanding count
E        subtract the outstanding count from ``cq_free_i`` and size the
         fetch
F        issue or cancel: raise the in-flight and outstanding counts,
         record the slot and queue the AR
=======  ==============================================================

kh_regs reads the CQ pointers named in stage C from its register files and
registers their free count, so ``cq_free_i`` in stage E is the count of the
CQ named in stage C. The CQ is named from the record RAM output, which is
used only as an address there. No stage of B to E ever holds, so the name and
the count stay paired. The count misses the tail reservations of kh_cpl in
the two cycles before stage C, so a posting from kh_cpl lowers the
outstanding count only two cycles after it is taken. kh_cpl reports a
posting no earlier than the tail write that reserved its entries, so the
credit can be low for a few cycles but never too high.

The counts are raised in stage F, so the outstanding count sampled in stage D
misses the fetches issued in the two cycles before. A grant whose CQ matches
one of those two is cancelled in stage E, and its SQ requests again at once.
The first grant of a group on one CQ always goes ahead. Stage F checks once
more that fetching is still allowed, and cancels a grant whose SQ was deleted
or created after stage B, because its head, tail and record belong to the
queue as it was.

A grant can start in every cycle. A queue configuration write takes the SQ
record RAM in a cycle in which stage B does not read it, and no grant is made
while a configuration write waits.

Storage
-------

=====================  ==============================================
Storage                Contents
=====================  ==============================================
SQ record RAM          base page, size and CQ id per SQ, 129 x 76
                       (``kh_sram_sp``)
fetch buffer           16 slots x 8 entries x 64 B, 256 rows x 256 bits
                       (``kh_sram_sp``)
flops per SQ           class, enabled, halted, fetch-in-flight, asleep,
                       CQ id (8 bits), in-flight count (10 bits)
flops per CQ           outstanding count (10 bits)
flops per slot         SQ, CQ, first index, count, next head, beat
                       count, error, superseded
=====================  ==============================================

Slot 15 is kept for the admin SQ and slots 0 to 14 serve the I/O SQs. The AR
carries the slot in ARID[3:0]. R beats are written into the fetch buffer at
``{slot, beat}`` one cycle after they arrive, and R is never held back.

Hand-off
--------

When the last beat of a fetch arrives without error, the SQ head is written
on ``sq_head_wr_o`` and an I/O slot joins the completion order. Entries leave
on two channels, ``sqe_o[SqeIo]`` and ``sqe_o[SqeAdmin]``, each with its own
valid and ready and its own output queue (four entries for I/O, two for
admin), so entries that wait for a tag of one kind never hold up the other
kind. An I/O cursor serves the completed I/O fetches in completion order and
an admin cursor serves the admin slot. They share the buffer port entry by
entry, and the admin cursor goes first. A cursor starts an entry only while
its output queue has room for it and for the entry that may still be in the
read pipe, so a cursor whose queue is full gives the port to the other one.

Each entry is two buffer rows, read in consecutive reads (R writes first) and
joined in front of its output queue, so the hand-off rate is one entry every
two cycles while no R beat takes the buffer port. This is far above the one
command per 128 cycles that the bus allows at 4 KiB. The slot is freed after
its last row is read.

Counts
------

The in-flight count of an SQ is raised by the fetch size at issue, lowered by
one on each ``sq_ret_i`` and lowered by the fetch size when the fetch fails.
The outstanding count of a CQ is raised at issue, lowered by
``cq_post_i.count`` and also lowered when a fetch fails. Firmware reads the
in-flight count to complete Delete SQ. A fetch dropped after a create of its
SQ takes back its counts like a failed one.

Errors, deletion, drain and reset
---------------------------------

An R response other than OKAY on any beat of a fetch marks the fetch failed.
At its last beat the SQ is halted, the counts are taken back, the head is not
moved and the entries are not handed on. The SQ id is queued as an event in
the window (four deep, with an overflow bit) and ``irq_o`` is raised while an
event or the overflow bit is set. You resume the SQ by writing its id to
RESUME, which fetches the same entries again.

Deleting an SQ (``sq_cfg_i.create`` = 0) removes it from arbitration at once
and cancels a grant still in the pipeline. A fetch already issued finishes
and its entries are handed on.

A create marks every issued fetch of its SQ whose last beat has not been
judged, including one judged in the cycle of the create. A marked fetch is
dropped when its last beat is judged: it writes no head, its entries are not
handed on, an error on it halts nothing and raises no event, and its counts
are taken back. Its fetch-in-flight bit falls at once, so the new queue is
next fetched from its own head. ``sq_cfg_ready_o`` is low in the cycle after a
last beat is judged, so a create that misses the fetch finds its head write
either in kh_regs, whose create kills it, or already written and then zeroed.
The entries of a fetch judged before the create are still handed on, with the
CQ of the fetch.

During a drain no grant is made, a fetch that completes is dropped without a
head write, and completed fetches are freed without reading. kh_cmdctx takes
no entry during a drain and expects an offered entry to stay offered, so the
entries already in the output queues stay there until the clear and are not
counted in ``busy_o``. ``busy_o`` falls when the issued reads have returned. ``clr_i`` returns all
control state to reset, including every SQ's enabled bit, while the settings
in the window are kept.

Firmware registers
------------------

Window 2. Every register is 32 bits. An unmapped offset, or a write to a
read-only register, answers with ``err``.

=============  ===========  ======  ============  ===============================================
Offset         Name         Access  Reset         Fields
=============  ===========  ======  ============  ===============================================
000h           CTRL         RW      0000_0000h    [0] WRR: 0 round robin, 1 weighted round robin
                                                  with urgent class
004h           ARB          RW      0000_0007h    [2:0] AB, [15:8] LPW, [23:16] MPW, [31:24] HPW,
                                                  as in the NVMe Arbitration feature (weights
                                                  0's based)
008h           STATUS       RO,     0000_0000h    [0] EVT, a halt event is queued;
                            W1C                   [1] OVF, an event was lost (write 1 to clear)
00Ch           EVENT        RO      0000_0000h    [7:0] SQ id of the oldest event, [31] valid
010h           EVENT_POP    WO      n/a           any write removes the oldest event
014h           RESUME       WO      n/a           [7:0] SQ id whose halt is cleared
020h to 030h   HALT0..4     RO      0000_0000h    bit q mod 32 of word q / 32: SQ q is halted
400h + 4q      INFLIGHT[q]  RO      0000_0000h    [9:0] entries of SQ q fetched and not yet
                                                  returned by kh_cpl, q = 0..128
=============  ===========  ======  ============  ===============================================

Tests
-----

The testbenches are ``dv/unit/sqarb/tb_sqarb_arb.sv`` and
``dv/unit/sqarb/tb_sqarb.sv``. ``tb_sqarb`` takes ``+tb_seed=N`` to pick
another random stream, ``+nonempty_lag`` to make its pointer file show a head
write in ``sq_nonempty_i`` and its reads one cycle later than the contract
allows, ``+case_only`` to run only its first two directed cases,
``+sleep_only`` to run only the sleep case, ``+fetch_error_only`` to run only
the failed fetch case of the sleep and ``+recreate_only`` to run only the
create case. Its pointer file model follows the
kh_regs contract: registered reads, a head write seen two cycles after it, a
free count that misses the postings of the two cycles before its CQ is named,
and a CQ head write reported two cycles after the host frees the entries.

==================================  ===============================================
Test                                What it checks
==================================  ===============================================
``sqarb_arb``                       ``kh_sqarb_arb`` against a cycle model of
                                    admin-first, urgent, weighted and round-robin
                                    selection over all 129 SQs: 40,000 random
                                    cycles with mode and weight changes and a reset
                                    in the middle, the exact 4:2:1 share at weights
                                    3/1/0, and urgent ahead of every weighted class
``sqarb``                           the whole unit against a model of the pointer
                                    file, host memory and the completion side:
                                    exact fetch sizes at the queue wrap, at a 4 KiB
                                    boundary, at the CQ credit and at an
                                    arbitration burst of two; admin fetched first
                                    and handed off ahead of I/O fetches not yet
                                    started; each channel carrying only its own
                                    kind; admin entries delivered within 1,000
                                    cycles while the I/O channel is held with 64
                                    entries waiting, and I/O entries delivered
                                    while the admin channel is held with 12;
                                    one fetch per SQ, at its head; every
                                    entry delivered once, in order, with its data,
                                    CQ and index; the CQ credit held at every AR;
                                    R SLVERR halting the SQ with window event, halt
                                    bit, overflow scan and resume; in-flight counts
                                    read in the window; reset in mid-traffic with
                                    configuration in the first cycle after it;
                                    drain with ``busy_o`` falling, then clear;
                                    ``busy_o`` low when idle. Random AR, R and entry
                                    backpressure, interleaved and out-of-order R
                                    beats, a cycle watchdog
``sqarb_lag``                       ``sqarb`` with ``+nonempty_lag``: no entry is
                                    fetched twice with one cycle more of pointer
                                    file latency
``sqarb_cq_sleep``                  a CQ of four entries filled with no head
                                    write: ``busy_o`` low and no fetch for 2,000
                                    cycles with ``cq_wait_o`` high; the request in
                                    the cycle after a head write; a dropped
                                    posting returning one credit; one head write
                                    waking three SQs on one CQ; a head write 0 to
                                    9 cycles after a wake whose grant finds no
                                    credit; delete and create of a sleeping SQ;
                                    a clear while SQs sleep. ``sqarb`` runs this
                                    case too, and checks throughout that no SQ
                                    sleeps for more than 48 cycles while the
                                    model gives its CQ credit
``sqarb_sleep_fetch_error``         SQs 1 and 2 on a CQ with three free entries:
                                    SQ 1 takes the whole credit and its fetch
                                    gets SLVERR on the last beat with the grant
                                    of SQ 2 in stages A to F or asleep, over 8
                                    runs that must cover stages C to F. SQ 2 is
                                    fetched within 48 cycles of the failed fetch
                                    with no head write and no posting, and its
                                    grant in D, E or F has found no credit.
                                    ``sqarb`` runs this case too
``sqarb_recreate``                  SQ 5 deleted and created again while its last
                                    beat is held, with OKAY and with SLVERR data:
                                    no head write, no entry handed on, no halt,
                                    counts back, and the new queue fetched from
                                    head 0 only after the old fetch ends; a delete
                                    alone, whose fetch writes its head and hands
                                    its entries on; a create 1 to 7 cycles after
                                    the last beat, where the pointer file model
                                    kills head writes as kh_regs does, and which
                                    must include the cycle in which the beat is
                                    judged; a create while the grant is in stages
                                    C to F and after its issue. ``sqarb`` runs
                                    this case too
``sqarb_grant_masks_stale_ready``   the protocol model's ``queue_no_grant_mask``
                                    counterexample: one SQ with two entries and
                                    slow read data is fetched exactly once, and
                                    ``ready_wake_o`` is high only in the cycle in
                                    which ``stop_fetch`` falls, then the refill
                                    case below
refill case (in ``sqarb``,          one SQ refilled by exactly one fetch of 8
``sqarb_lag`` and                   entries in the cycle after each of 12 head
``sqarb_grant_masks_stale_ready``)  writes: 12 fetches of 8, each starting where
                                    the last one ended, every entry once
==================================  ===============================================

The RR and WRR shares over whole queues at the top level, and the doorbell to
request latency, are not measured by these tests. ``top_cq_full_idle`` measures
the clock-enable fall with a full CQ and the CQ head doorbell to request
latency at the top level.
