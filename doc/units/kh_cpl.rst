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
list is a head and a tail tag per CQ in flops, a pending count per CQ, and a
link RAM indexed by tag. An entry that finds its CQ list empty becomes the
head, otherwise it is linked behind the tail. The intake takes one completion
per cycle. It waits while the list walk owns the RAM ports and while its own
CQ is being sized in stage G4.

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
list walk ends, which is always after its tail write is visible in
``cq_room_i``.

=======  ==============================================================
Stage    Work
=======  ==============================================================
G0       arbitrate, take a burst entry, mask the CQ
G1       read the CQ record RAM and the CQ head and reserved tail
G2       register the RAM output
G3       limit the burst by the free entries, the wrap and the page
G4       take the pending entries, then issue or cancel
=======  ==============================================================

The burst is the smallest of 8 entries (``Cfg.cpl_merge``), the CQ's pending
entries, its free entries ((head - tail - 1) mod size), the entries to the
end of the queue and the entries to the next 4 KiB boundary (256 entries of
16 bytes). At issue the tail is reserved at once on ``cq_tail_wr_o``, the
phase bit kept per CQ in kh_cpl is inverted when the reserved tail wraps to
zero, and ``cq_post_o`` reports the entries to kh_sqarb. A burst of zero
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
CQ return in issue order. A list of bursts per AWID in flops pairs each B with
its burst without a search. The stamp of a burst is ``tb_now_i`` in the cycle
its AW is taken.

Write responses and returns
---------------------------

A B response starts the return of its burst. For each entry, in order, one
``tag_ret_o`` and one ``sq_ret_o`` with the tag and SQ id are sent, one entry
per cycle when both channels are ready. For a CQ with ``ien`` set, an OKAY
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
                       (``kh_sram_sp``)
link RAM               512 x 9, next tag in the CQ list (``kh_sram_sp``)
CQ record RAM          base page, size, vector, interrupt enable, 129 x 77
                       (``kh_sram_sp``)
flops per CQ           enabled, halted, phase, mask, pending count, head
                       and tail tag
burst table            16 bursts: CQ, count, vector, stamp, 8 tags and SQ
                       ids; lists per AWID
=====================  ==================================================

At most 16 bursts are granted and not yet returned. A grant also needs room
for its posting in the 16-entry ``cq_post`` queue.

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
``cpl_post_busy``              kh_cpl_post alone (``dv/unit/cpl/tb_cpl_post.sv``):
                               ``busy_o`` is high in every cycle in which an
                               accepted burst has entries or an event not yet
                               returned, and low once all are returned, for lone
                               and back-to-back bursts under random backpressure
=============================  =====================================================
