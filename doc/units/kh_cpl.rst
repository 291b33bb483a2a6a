kh_cpl
======

kh_cpl writes completion entries into the host's completion queues. It stages
each completion from kh_cmdctx by tag, keeps the staged entries of each CQ in
arrival order, and posts up to eight consecutive entries of one CQ in one AXI
write burst. After the burst's write response it returns the tags to
kh_cmdctx, returns the per-SQ counts to kh_sqarb and sends one interrupt event
to kh_irq.

The unit is split into ``kh_cpl`` (intake, lists, arbitration, grant pipeline
and firmware window) and ``kh_cpl_post`` (list walk, beats, AW and W, write
responses and returns).

Intake
------

A completion is registered, and in the next cycle SQHD is read from the
pointer file for its SQ (``sqhd_qid_o``), so SQHD is the SQ head at the time
the entry is formed. The entry (DW0, SQHD, SQ id, CID and status) is written
into the staging RAM at its tag, and the tag is appended to its CQ's list. A
list is a head and a tail tag per CQ in register files, a pending count per
CQ in flops, and a link RAM indexed by tag. The list tail is read when the
completion is taken, and a tail written by the completion before it in the
same cycle is forwarded. An entry that finds its CQ list empty becomes the
head, otherwise it is linked behind the tail. The intake takes one completion
per cycle, beside the list walk, which uses the read ports. It waits while
its own CQ is being sized in stage G4, and for one cycle at a walk end that
moves a list head, because both write the list head file.

A completion whose CQ is not created, or whose CQ id is above 128, is
dropped instead of staged. Its tag
and SQ id go to the return queues of ``kh_cpl_post`` in a cycle without a
burst return, ``cq_post_o`` reports one entry for the CQ so that the fetch
credit in kh_sqarb stays balanced, and an event of kind 1 is queued in the
window. The drop waits for a cycle in which stage G4 and the halt event
leave the posting queue and the event queue free. kh_regs refuses the queue
operations that would leave an SQ on a missing CQ, so a drop points to a
firmware fault.

Arbitration and grant
---------------------

A CQ requests when it has pending entries, ``cq_room_i`` is set, it is
created and not halted, and no drain is in progress. The request vector is
registered and ``kh_rr_arb`` serves it round robin, so a full CQ never blocks
the others. A granted CQ is masked from the grant until two cycles after its
list walk ends. The mask holds the CQ's list head until the walk end has
written it, and it covers the tail reservation. With the tail write valid in
cycle T, the walk ends in T+2 at the earliest, so the next grant of the CQ
is in T+5 at the earliest and uses ``cq_room_i`` of T+4. The pointer file
must therefore show a tail write in ``cq_room_i`` by T+4, and in
``cq_rd_tail_i`` for a queue ID presented in T+5 (in T+4 once the ID is
presented at the grant). kh_regs shows it in T+1.

=======  ==============================================================
Stage    Work
=======  ==============================================================
G0       arbitrate, take a burst entry, mask the CQ
G1       read the CQ record RAM and the CQ head and reserved tail
G2       register the RAM output
G3       limit the burst by the free entries, the wrap and the page; read
         the list head and the phase
G4       take the pending entries, then issue or cancel
=======  ==============================================================

The burst is the smallest of 8 entries (``Cfg.cpl_merge``), the CQ's pending
entries, its free entries ((head - tail - 1) mod size), the entries to the
end of the queue and the entries to the next 4 KiB boundary (256 entries of
16 bytes). At issue the tail is reserved on ``cq_tail_wr_o`` in the next
cycle, the phase bit kept per CQ in kh_cpl is inverted when the reserved tail
wraps to zero, and the posting is queued for ``cq_post_o``, whose output
register shows it no earlier than the tail write. Whether entries remain
behind the burst is decided at G4 from the pending count, which includes an
entry taken while the grant was in G3. A burst of zero
entries, or one whose CQ was halted, deleted or drained meanwhile, is
cancelled and its CQ unmasked.

Posting
-------

Each issued burst is queued for the walk, which starts only when the W queue
can take the whole burst, so the walk never stalls. The walk reads the staging
RAM and the link RAM together, one entry per cycle, taking the next tag
straight from the link RAM output. Entries are packed two per 256-bit beat in
the NVMe layout of ``kh_cqe_t``. The AW starts at the 32-byte beat that holds
the first entry, so a burst whose first entry has an odd index has a first
beat with only its upper 16 bytes strobed, and an odd count leaves the last
beat half strobed. When entries remain in the CQ list, the link of the last
walked entry becomes the new list head.

Every burst of CQ q carries AWID {1, q[6:0]}, so the write responses of one
CQ return in issue order. Each of the 16 burst entries keeps its place in
the order of its AWID (oldest and youngest flags and a link), so a B is
paired with the oldest unanswered burst of its AWID by one compare per burst
entry. The B takes the burst out of that order. The stamp of a burst is
``tb_now_i`` in the cycle its AW is taken. The walk starts only when the W
queue can take the whole burst and the 4-entry AW queue has room.

Write responses and returns
---------------------------

A B response starts the return of its burst. For each entry, in order, one
``tag_ret_o`` and one ``sq_ret_o`` with the tag and SQ id are sent, one entry
per cycle when both channels are ready. The tags and SQ ids of the burst
entries are read from a register file one cycle before the return, and a
read is issued only when both 3-entry return queues have room for it. For a CQ with ``ien`` set, an OKAY
response also sends one ``irq_evt_o`` with the CQ's vector, the burst's entry
count and its stamp. Events go out only after the B response because the
message port is not ordered with the AXI write channel. B is accepted only
when the previous return is complete and the event queue has room.

Storage
-------

=====================  ==================================================
Storage                Contents
=====================  ==================================================
staging RAM            512 x 87: DW0, SQHD, SQ id, CID, status
                       (``kh_rf_1r1w``)
link RAM               512 x 9, next tag in the CQ list (``kh_rf_1r1w``)
list head and tail     129 x 9 each (``kh_rf_1r1w``)
phase                  129 x 1 (``kh_rf_1r1w``)
CQ record RAM          base page, size, vector, interrupt enable, 129 x 77
                       (``kh_sram_sp``)
flops per CQ           enabled, halted, mask, request, pending count
burst entries          16 bursts x 8 entries, tag and SQ id
                       (``kh_rf_1r1w``)
burst table            16 bursts in flops: CQ, count, vector, stamp, place
                       in the AWID order
=====================  ==================================================

Register files of 16 entries or fewer are flops (the per-CQ files at the
layout size). The pending counts stay in flops, because the request vector
needs every CQ's count to be nonzero, and the window reads any CQ's count in
the cycle of its access. At most 16 bursts are granted and not yet returned.
A grant also needs room for its posting in the 16-entry ``cq_post`` queue and
for its descriptor in the 8-entry walk queue, counting the grants in G1 to
G4.

Errors, drain and reset
-----------------------

A B response other than OKAY halts the CQ, and in the next cycle queues its
id as an event of kind 0 in the window (four deep, with an overflow bit) and
raises ``irq_o``. The event is registered so that the B channel does not
reach the intake ready through the drop path. The tags and SQ counts of the
burst are still returned, and no interrupt event is sent for it. A burst of
the same CQ that was granted before the halt still completes. You resume the
CQ by writing its id to RESUME. An event can name a CQ that is no longer
halted when a second burst failed before the resume.

A CQ is created with no staged entries. A CQ can be deleted only when no SQ
uses it, and an SQ delete completes only when its count of commands in
flight, which includes staged completions, is zero.

A halted CQ keeps its reserved entries in the pointer file and its later
completions staged. Neither holds ``busy_o`` high during a drain, because a
halted CQ does not request and the list walk is not involved, so the CC.EN
and FLR drain ends and its clear releases both. The window event queue,
its overflow bit and the one-cycle window answer are the shared
``kh_fw_window`` in rtl/common, which kh_sqarb and kh_irq also use.

During a drain every ``cpl_req_i`` is accepted and dropped, no burst is
granted, and issued bursts finish with their returns. Entries already pending
in a list do not keep ``busy_o`` high during a drain, and ``clr_i`` discards
them. ``busy_o`` is also low while the only pending entries belong to CQs
without room, because the CQ head doorbell that makes room wakes the unit.

Firmware registers
------------------

Window 5. Every register is 32 bits. An unmapped offset, or a write to a
read-only register, answers with ``err``.

=============  ===========  ======  ============  ===============================================
Offset         Name         Access  Reset         Fields
=============  ===========  ======  ============  ===============================================
000h           STATUS       RO,     0000_0000h    [0] EVT, an event is queued;
                            W1C                   [1] OVF, an event was lost (write 1 to clear)
004h           EVENT        RO      0000_0000h    [7:0] CQ id of the oldest event, [8] kind (0
                                                  write error halt, 1 completion dropped),
                                                  [23:16] SQ id of a drop, [31] valid
008h           EVENT_POP    WO      n/a           any write removes the oldest event
00Ch           RESUME       WO      n/a           [7:0] CQ id whose halt is cleared
020h to 030h   HALT0..4     RO      0000_0000h    bit q mod 32 of word q / 32: CQ q is halted
400h + 4q      PENDING[q]   RO      0000_0000h    [9:0] staged entries of CQ q not yet granted,
                                                  q = 0..128
=============  ===========  ======  ============  ===============================================

Tests
-----

The testbench is ``dv/unit/cpl/tb_cpl.sv``. It takes ``+tb_seed=N`` to pick
another random stream and ``+case_only`` to run only its first directed case.

=============================  =====================================================
Test                           What it checks
=============================  =====================================================
``cpl``                        against a model of the pointer file, host memory,
                               host consumer and the command side: a full CQ of 16
                               with 12 pending entries that posts bursts of 1 (to
                               the wrap), 8 and 3, with the pending count read in
                               the window; random traffic over 8 CQs of 2 to 512
                               entries, some with head doorbells held back for
                               long; every entry compared field by field at its
                               slot in order; SQHD within the values seen between
                               acceptance and write; phase per pass; no write to a
                               slot the host has not released; no wrap and no 4 KiB
                               crossing; one AWID per CQ with B answered in random
                               order across CQs; tag and SQ returns in B order
                               with the right tags while tags are reused and CQs
                               are full; postings matching every tail reservation;
                               interrupt events with vector, count and AW stamp;
                               B SLVERR halting the CQ with event, halt bit,
                               overflow scan and resume; six failed bursts while
                               firmware waits, with the four oldest events kept
                               in order and OVF and ``irq_o`` held until OVF is
                               written; completions for CQs 100 and 128 that
                               were never created, and for CQ id 250, dropped
                               with tag and SQ
                               returns, one posting each and a kind 1 event
                               naming SQ and CQ, six drops keeping four events
                               and setting OVF, and a drop among traffic to a
                               created CQ; reset in mid-traffic with
                               configuration in the first cycle after it; drain
                               dropping completions and letting bursts finish,
                               then clear. Random backpressure on AW, W, B and
                               every output channel, a cycle watchdog
``cpl_merge_reserved_tail``    the pipeline model's ``cpl_posted_tail_room``
                               counterexample: in a CQ of 3 entries that the host
                               does not release, with the first AW held, the
                               second completion takes slot 1 and the third and
                               fourth wait
``cpl_room_by_one``            CQ 1 of 16 entries with head 8, reserved tail 15
                               and five staged completions: a burst of one to
                               the wrap, then four from slot 0; then four
                               staged completions on a full CQ that the host
                               releases one entry at a time, one burst of one
                               each; then six staged completions when the head
                               doorbell passes the wrap. Every tail write, slot
                               and phase is checked, and no slot may be
                               reserved twice before its head doorbell
``cpl_room_by_one_lag3``,      the same case, and the whole ``cpl`` test, with a
``cpl_ptr_lag3``               pointer file that shows each tail write three
                               cycles later than kh_regs does
``cpl_return_overlap``         the returns of a burst of CQ 3 are held after its
                               B while later bursts of CQ 3 are walked, written
                               and answered
``cpl_intake_in_grant``        a completion for the granted CQ taken while its
                               grant is in G1, G2, G3 and G4, ten times each
``cpl_post_busy``              kh_cpl_post alone (``dv/unit/cpl/tb_cpl_post.sv``):
                               ``busy_o`` is high in every cycle in which an
                               accepted burst has entries or an event not yet
                               returned, and low once all are returned, for lone
                               and back-to-back bursts under random backpressure
=============================  =====================================================
