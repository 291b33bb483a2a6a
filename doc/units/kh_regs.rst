kh_regs
=======

kh_regs holds the NVMe controller registers of BAR0, the 129 pairs of doorbells
with the queue pointer file behind them, the enable, disable and shutdown
sequencing, and the firmware APB port. It runs on the free clock and is never
gated.

The unit is split into five modules under ``rtl/regs``:

=================== ===========================================================
Module              Contents
=================== ===========================================================
``kh_regs``         Top level, wiring only.
``kh_regs_bar``     BAR0 AXI4 slave, burst engine and MSI-X forwarding.
``kh_regs_ctrl``    CAP to ACQ, CSTS, the enable state machine and the queue
                    configuration channels.
``kh_regs_ptr``     Pointer file, doorbell checks and the registered flags.
``kh_regs_field``   One pointer field, its register file copies and written
                    bits.
``kh_regs_fw``      APB slave, window 0 registers, the doorbell event queue and
                    forwarding to windows 1 to 7.
=================== ===========================================================

BAR0 slave
----------

Each request channel (AW, AR and W) enters through a two-entry skid buffer
(``kh_skid``), so the AXI readies come from flops alone. The B and R channels
leave through two-entry queues, so every signal of ``bar_rsp_o`` is a flop.

W ready is a flop that is high only while the engine holds a write burst whose
beats have not all been accepted at the port and the B queue will still have
room in the next cycle. A W beat is therefore taken by the engine in the cycle
after its handshake, so the handshake marks the take. These beats wait longer:

* a beat of the MSI-X window, which also waits for kh_irq's ``ready`` and for
  fewer than six outstanding kh_irq answers,
* a later beat of the same burst behind such a beat (an INCR burst past the
  end of the table or PBA),
* a beat whose handshake comes in the cycle before a clear, which is taken in
  the cycle after the clear, two cycles after its handshake.

Because only the burst that the engine holds has beats accepted, no read or
other burst is served while a W beat waits in the intake, and a doorbell beat
(which never follows an MSI-X beat in a burst) is always taken in the cycle
after its handshake outside a clear. The skids are not cleared, so a beat
accepted at the port in a clear cycle waits in its skid and reaches the engine
after the clear. A reset empties them.

The engine counts the W beats that have passed the port and not yet reached it
(``w_held_q``, at most two). At an FLR clear the count, with any beat accepted
in the clear cycle, is copied into ``w_drop_q``, and the engine then takes that
many beats without effect. A discarded beat writes no register, rings no
doorbell, sends no request to kh_irq and does not wait for kh_irq. Its address
and the burst's beat count advance as usual, and the burst's B is queued with
its last beat. At a controller reset clear nothing is discarded, and the
waiting beats act after the clear, so a doorbell among them finds its queue
deleted and is refused.

Behind the skids one burst is served at a time, one beat per cycle. The engine
takes a new AW or AR when it is idle or in the cycle of the last beat of the
current burst. The first W beat of a burst is accepted in the cycle after the
engine takes its AW, so a write burst of n beats takes n + 1 cycles when the
host presents every beat at once, and single-beat writes are taken every second
cycle. When both an AW and an AR wait, they are taken in turn, so a read waits
for at most one write burst, however many writes follow, and a write for at
most one read burst. A write burst keeps the engine until its last W beat
arrives, so a host that holds W back holds reads back too. A read is taken only when no
write burst is open, so its data includes every write whose B has been sent.
Nothing is taken from the skids while ``clr_i`` is high. Every response is
OKAY.

The slave accepts INCR, FIXED and WRAP bursts. An AxSIZE above 8 bytes is
treated as 8 bytes. Each beat is decoded on its 8-byte aligned address and
covers two 32-bit registers. A register half is written only when one of its
strobes is set, and the strobed bytes are merged into the register. A doorbell
takes bits 15:0 of its whole 32-bit word when any of its four strobes is set,
and bits 31:16 are ignored.

========================== =====================================================
Address                    Behaviour
========================== =====================================================
0000h to 0037h             Controller registers, see below.
0038h to 0FFFh             Read zero, writes ignored.
1000h to 1407h             Doorbells of queues 0 to 128. Reads return zero.
1408h to 1FFFh             Read zero, writes ignored, no doorbell event.
2000h to 280Fh             MSI-X table, forwarded to kh_irq.
3000h to 3017h             MSI-X PBA, forwarded to kh_irq.
any other address          Read zero, writes ignored.
========================== =====================================================

Every beat in the MSI-X ranges is one ``msix_req_o`` request with the offset in
its window and ``pba`` set for the PBA. kh_irq answers every request, read or
write, with one ``rvalid`` in order. A write beat is complete when kh_irq takes
it, and up to six write answers may be outstanding. A read beat waits for its
answer. A controller reset clear keeps the table, and kh_irq finishes every
request it has taken and answers it after the clear, so a read that waits at
that clear returns the table data. An FLR clear empties the table and drops
the answers not yet given, so a read that waits at an FLR clear returns zero
data, and the outstanding count restarts from zero.

Controller registers
--------------------

======= ======== ====== ============ =================================================
Offset  Name     Access Reset        Fields
======= ======== ====== ============ =================================================
00h     CAP      RO     0000_0020\_  MQES 15:0 = FFFFh, CQR 16 = 1, AMS 18:17 = 01b,
                        1403_FFFFh   TO 31:24 = 20, DSTRD 35:32 = 0, CSS 44:37 = 01h,
                                     MPSMIN 51:48 = 0, MPSMAX 55:52 = 0
08h     VS       RO     0001_0400h
0Ch     INTMS    RO     0            Writes ignored.
10h     INTMC    RO     0            Writes ignored.
14h     CC       RW     0            EN 0, CSS 6:4, MPS 10:7, AMS 13:11, SHN 15:14,
                                     IOSQES 19:16, IOCQES 23:20. Other bits read 0.
1Ch     CSTS     RO     0            RDY 0, CFS 1, SHST 3:2.
20h     NSSR     RO     0            Not supported (CAP.NSSRS = 0).
24h     AQA      RW     0            ASQS 11:0, ACQS 27:16.
28h     ASQ      RW     0            Bits 63:12, bits 11:0 read 0.
30h     ACQ      RW     0            Bits 63:12, bits 11:0 read 0.
======= ======== ====== ============ =================================================

Enable and disable
~~~~~~~~~~~~~~~~~~

When CC.EN goes from 0 to 1, the unit checks the configuration and raises the
enable event (FW_IRQ_STATUS bit 0). The check bits are kept in CTRL_STATUS:

* bit 4: CC.CSS is not 000b (NVM command set),
* bit 5: CC.MPS is not 0 (4 KiB pages),
* bit 6: CC.AMS is neither round robin nor weighted round robin with urgent,
* bit 7: AQA.ASQS or AQA.ACQS is zero.

Firmware answers in CTRL_ACK. A refusal, or an acceptance while any check bit
is set, sets CSTS.CFS. An acceptance with no check bit set sends the admin SQ
(``create`` = 1, qid 0, base from ASQ, size ASQS, prio 0) on ``sq_cfg`` and the
admin CQ (qid 0, base from ACQ, size ACQS, vector 0, ``ien`` = 1) on ``cq_cfg``.
The pointer file enables each admin queue when its config is taken, and CSTS.RDY
rises in the cycle after both were taken. ``fetch_en_o`` is CSTS.RDY while
CSTS.SHST is 00b.

When CC.EN goes from 1 to 0 in any state, ``drain_req_o`` rises and stays high
until ``drain_done_i``. The clear from kh_pm that comes before it disables every
queue and zeroes the pointer file, drops a queue config that is still offered,
empties the doorbell event queue and clears the enable, shutdown and overflow
event bits. CC, AQA, ASQ, ACQ and the window 0 settings are kept. At
``drain_done_i`` CSTS returns to zero. If CC.EN was written back to 1 during the
drain, the enable event is raised at that point and the checks run on the CC
value of that cycle.

An FLR clear (``clr_i`` with ``pm_ctl_i.flr``) does all of that and also returns
CC, AQA, ASQ, ACQ, CSTS and the enable state machine to their reset values. A
host read that is in flight during an FLR clear may return the value from either
side of it.

Shutdown
~~~~~~~~

A CC write with a nonzero SHN while CSTS.SHST is 00b sets SHST to 01b and
raises the shutdown event (FW_IRQ_STATUS bit 1). Firmware writes the shutdown
complete bit of CTRL_ACK when it is done, which sets SHST to 10b. Further SHN
writes are ignored until SHST returns to 00b at the end of a controller reset.
Fetching stops while SHST is not 00b.

Pointer file and doorbells
--------------------------

Each of the 129 queue pairs has an SQ tail, SQ head, SQ size, CQ head, reserved
CQ tail and CQ size, held in ``kh_rf_1r1w`` register files, and two enabled bits
in flops. Sizes are NVMe 0's based. Every field has one writer and one register
file copy for each reader, so a write never waits for another write
(``kh_regs_field``):

=========== ============================ ==================================================
Field       Writer                       Copies
=========== ============================ ==================================================
SQ tail     SQ tail doorbell             head lane, ``sq_rd``, firmware
SQ head     ``sq_head_wr_i`` (kh_sqarb)  SQ doorbell lane, ``sq_rd``, ``sqhd``, firmware
SQ size     SQ create                    SQ doorbell lane, firmware
CQ head     CQ head doorbell             CQ doorbell lane, tail lane, ``cq_rd``, ``cq_free``,
                                         firmware
CQ tail     ``cq_tail_wr_i`` (kh_cpl)    CQ doorbell lane, ``cq_rd``, ``cq_free``, firmware
CQ size     CQ create or delete          CQ doorbell lane, tail lane, ``cq_free``, firmware
=========== ============================ ==================================================

The register files have no reset. Each field has a written bit per queue in
flops, which ``rst_ni``, the clear and a create of the queue zero, and which a
write sets. A read of an entry whose bit is low returns zero, so a create gives
zero pointers without writing them, and nothing from power-up is ever seen. A
delete keeps the SQ pointers, so that completions of commands still in flight
report the head their entries left, and zeroes the CQ pointers.

Each writer has a lane of two stages. Stage 0 is the cycle in which the engine
takes the doorbell beat, or in which the unit's write pulse is high. It reads
the lane's copies of the other fields and samples the enabled bit. Stage 1
checks and writes the field into all its copies, and writes the flag. A lane
that reads a field written by another lane takes it from that lane's stage 1 in
the same cycle or from its write of the previous cycle, one compare each, so the
two writers of one queue in one cycle both take effect and the flag is the
compare of both new pointers. A config of the queue kills the lane operations
of that queue in stage 0, and a create or CQ config also those in stage 1. A
clear drops both stages, so a write taken before a clear never lands after it.

A doorbell is checked in stage 1 against the pointers of that cycle, with the
enabled bit of stage 0:

* a queue that is not enabled gives an invalid doorbell register event,
* an SQ tail or CQ head greater than the queue size gives an invalid doorbell
  value event,
* a CQ head that is not between the current head and the reserved tail, inclusive
  and wrapping at the end of the queue, gives an invalid doorbell value event.
  A tail written by kh_cpl in the same cycle is not seen, which only makes the
  check stricter.

The SQ tail check compares the new tail directly at the register file output.
This is the one place where a register file output feeds logic without a
register first, so that the doorbell reaches kh_sqarb in time.

A refused doorbell changes nothing. ``sq_db_o`` and ``cq_db_o`` are pulsed at
decode, in stage 0, for a doorbell of an enabled queue, before its value is
checked, so a refused value can keep a unit's clock on for one cycle. A
doorbell that meets a clear is dropped but still pulses its wake, which keeps
``clr_i`` off both outputs. ``sq_nonempty_o[q]`` is the enabled bit and tail not
equal to head. ``cq_room_o[q]`` is the enabled bit and the slot after the
reserved tail not being the head. Both are written by stage 1 and show a write
in the cycle after it.

============================ ======================================================
Cycle from the W handshake   Doorbell of SQ q
============================ ======================================================
0                            W handshake at the BAR0 port
1                            engine takes the beat, stage 0, ``sq_db_o``
2                            stage 1, check, tail and flag written
3                            ``sq_nonempty_o[q]`` high
4                            kh_sqarb's request
============================ ======================================================

A unit's pointer write with its valid in cycle t reaches the flags in t + 2 and
every read presented in t + 2 or later.

``cq_head_wr_o`` reports a CQ head doorbell to kh_sqarb in cycle 3, two cycles
after ``cq_db_o``. A head that passed its check was written in cycle 2, so a
free count on ``cq_free_qid_i`` named in cycle 3 already sees it. The report
comes whether the check passed or not, because a report of a refused doorbell
only makes kh_sqarb look at the credit of that CQ once more. A clear in cycle 2
or 3 drops it.

Every read port is a registered read with its data in the cycle after the
queue is named, and returns zero for a queue never written since its create
or a qid above 128:

============ ========================= ===================================================
Port         Named                     Data
============ ========================= ===================================================
``sq_rd``    kh_sqarb stage B          stage C, SQ tail and head
``cq_free``  kh_sqarb stage C          stage E, the CQ's head minus tail minus 1 modulo
                                       its entries, from the pointers of stage C, as a
                                       registered sum of the register file outputs
``cq_rd``    kh_cpl grant              G1, CQ head and reserved tail
``sqhd``     kh_cpl request take, and  every I1 cycle, the SQ head
             again while I1 waits
firmware     ``PTR_QID``               one cycle later, PTR_SQ, PTR_CQ, PTR_SIZE, PTR_EN
============ ========================= ===================================================

At full size the 22 copies are 110 ``fakeregfile_32x46`` macros, and the unit
is 34,003 cells and 4,356 flops (``make synth SYNTH_TOPS=kh_regs``), against
163,139 cells with the pointers in flops. At the layout size it is 17,142
cells (``make synth SYNTH_TOPS=kh_regs KH_BUILD=small``).

The consumer and firmware copies are read in every cycle and the lane copies
only for an operation. The sums of ``cq_free`` work on register file outputs,
which is a second exception to registering them first.

Doorbell events
~~~~~~~~~~~~~~~

Each refused beat becomes one entry in an 8-entry event queue, three cycles
after the engine takes it from the W skid. One entry holds the qid, the event kind of the SQ tail half and
of the CQ head half (0 none, 1 invalid register, 2 invalid value) and both
values written, so a 64-bit beat that fails on both halves takes one entry. An
event that finds the queue full is dropped and sets the overflow bit. Firmware
reads the head entry in DB_EVT and DB_EVT_VALUE and removes it by writing
DB_EVT_POP.

Queue operations
~~~~~~~~~~~~~~~~

Firmware fills QOP_QID, QOP_BASE_LO, QOP_BASE_HI, QOP_SIZE and QOP_ATTR and
writes QOP_CMD. The config is offered on the SQ or CQ channel from the next cycle
and QOP_STATUS.BUSY stays set until it is taken. A command is refused, with
QOP_STATUS.ERR set and nothing sent, when another config is still offered, while
the admin queues are being sent, for an unknown command, for qid 0 or a qid above
128, and for an SQ create whose CQ is 0 or above 128. ERR is updated by every
QOP_CMD write. Base, size and the other attributes are not checked, which is
left to firmware.

Firmware APB port
-----------------

The APB slave decodes ``paddr[15:12]``. A transfer starts in its first access
cycle and ends with PREADY from a register, so every transfer has at least one
wait state. Window 0 is served by kh_regs. For windows 1 to 7 the access is
offered on ``win_req_o`` until the unit's ``ready``, and the transfer ends in the
cycle after the unit's ``rvalid`` with its data and ``err`` as PSLVERR. Windows 8
to 15 answer PSLVERR. If a clear arrives while an answer from window 1 to 6 is
outstanding and the answer is not in that cycle, the transfer ends with PSLVERR
and zero data, because the cleared unit will not answer. kh_pm (window 7) is
never cleared.

``fw_irq_o`` is registered from FW_IRQ_STATUS and FW_IRQ_ENABLE.

Window 0 registers
~~~~~~~~~~~~~~~~~~

Unlisted offsets answer PSLVERR. Writes to read-only registers are ignored
without an error. Strobed bytes are merged into RW registers.

====== ============== ====== =========== ==========================================================
Offset Name           Access Reset       Fields
====== ============== ====== =========== ==========================================================
000h   ID             RO     4B48_0100h  31:16 "KH", 15:8 major 1, 7:0 minor 0
004h   FW_IRQ_STATUS  RW1C   0           0 enable event, 1 shutdown event, 2 doorbell event queue
                                         not empty (RO), 3 doorbell event dropped, 15:9 irq level
                                         of window 7 to 1 (bit 8 + w, RO)
008h   FW_IRQ_ENABLE  RW     0           Enables of the FW_IRQ_STATUS bits 0 to 3 and 9 to 15
00Ch   CTRL_ACK       WO     0           0 accept enable, 1 refuse enable, 2 shutdown complete
010h   CTRL_STATUS    RO     0           2:0 state (0 off, 1 waiting for acknowledge, 2 sending
                                         admin queues, 3 ready, 4 refused, 5 draining), 7:4 check
                                         bits, 8 CC.EN, 9 RDY, 10 CFS, 12:11 SHST
014h   CC             RO     0           Copy of CC
020h   QOP_QID        RW     0           7:0 queue identifier
024h   QOP_BASE_LO    RW     0           31:12 base address bits 31:12
028h   QOP_BASE_HI    RW     0           31:0 base address bits 63:32
02Ch   QOP_SIZE       RW     0           15:0 queue size, 0's based
030h   QOP_ATTR       RW     0           7:0 CQ of an SQ, 15:8 interrupt vector of a CQ, 16 interrupts
                                         enabled, 18:17 SQ priority (0 urgent to 3 low)
034h   QOP_CMD        WO     0           2:0 command: 1 create SQ, 2 delete SQ, 3 create CQ, 4 delete CQ
038h   QOP_STATUS     RO     0           0 BUSY, 1 ERR
040h   DB_EVT         RO     0           31 valid, 11:10 CQ head kind, 9:8 SQ tail kind, 7:0 qid.
                                         Zero while the queue is empty.
044h   DB_EVT_VALUE   RO     0           31:16 CQ head written, 15:0 SQ tail written
048h   DB_EVT_POP     WO     0           Any write removes the head entry
04Ch   DB_EVT_COUNT   RO     0           3:0 entries in the event queue
050h   PTR_QID        RW     0           7:0 queue shown by the PTR registers
054h   PTR_SQ         RO     0           31:16 SQ head, 15:0 SQ tail
058h   PTR_CQ         RO     0           31:16 reserved CQ tail, 15:0 CQ head
05Ch   PTR_SIZE       RO     0           31:16 CQ size, 15:0 SQ size
060h   PTR_EN         RO     0           1 CQ enabled, 0 SQ enabled
====== ============== ====== =========== ==========================================================

Window 0 settings (FW_IRQ_ENABLE, the QOP fields and PTR_QID) are kept across
every clear, FLR included. The event bits 0, 1 and 3, QOP_STATUS and the event
queue are cleared by every clear.

Reset
-----

Every control flop has the asynchronous reset. Each AXI ready is low during reset
and in the first cycle after it, and PREADY is low until a
transfer has been started. An APB access whose access phase falls in the first
cycle after reset is served normally. A burst that was open when a clear
arrives continues after it.

Tests
-----

``dv/unit/regs/tb_kh_regs.sv`` (tests ``regs``, ``regs_seed3``,
``regs_db_before_clear`` and ``regs_wr_before_flr`` in ``dv/tests.txt``) drives the unit alone with a host AXI master, an APB master,
models of kh_irq, kh_sqarb, kh_cpl, kh_pm and the window units, and a
cycle-level reference model of the registers, the pointer file, the event queue
and the enable state machine written from this page. The model checks every
registered output and read port in every cycle, every B and R response, every
request into kh_irq and the windows, every queue config and every APB answer.
The model applies each W beat from its handshake at the port by the rule of
``doc/interface.rst``: in the cycle after the handshake, one beat per cycle in
port order, an MSI-X beat when kh_irq takes it with the beats behind it waiting,
after the clear for a beat held at a controller reset clear, and never for a
beat held at an FLR clear, whose burst still expects its B. The model follows
AW and AR bursts as the engine takes them. A separate check compares the beats
that the engine takes from the intake skids with the beats accepted at the
port, so that every port beat reaches the engine once, in order and unchanged,
and no W beat is accepted before its AW. The same check fails when a doorbell beat is taken
later than the cycle after its W handshake, or another beat outside the MSI-X
window later than that cycle and not right behind an earlier beat, unless a
clear came between. Every output channel sees random backpressure, the
host leaves random gaps, and the run starts from random flop values.

============================== ====================================================================
Phase                          What it checks
============================== ====================================================================
reset values                   CAP, VS and zero holes, writes to read-only registers, PSLVERR
bursts                         INCR, FIXED and WRAP bursts of 4 and 8-byte beats with random
                               strobes over the registers and the doorbells
MSI-X                          table and PBA forwarding at the range ends, random strobes
enable refused                 refusal, check bits, CFS, disable of a refused controller
enable checks                  40 random CC and AQA configurations, accept and refuse
enable accepted                admin configs, RDY, fetch enable
doorbells on every queue       valid and invalid tail and head writes on all 129 queues,
                               disabled queues, 16-bit queue sizes
doorbell latency               ``sq_db_o`` when the engine takes the beat, ``sq_nonempty_o`` at
                               most three cycles after the W handshake
event overflow                 dropped event and the overflow bit
refused queue operations       qid 0, qid 129, unknown command, busy, deleted queue events
random traffic                 doorbells, pointer writes from the units, firmware reads of the
                               event queue and pointers, window forwarding, at 0%, 30% and 70%
                               backpressure
shutdown                       SHST 01b and 10b, fetch enable
disable and drain              drain handshake, queues cleared, ASQ kept
clear aborts                   a controller reset clear while a window answer and an MSI-X read
                               are outstanding (the window transfer ends with PSLVERR, the MSI-X
                               read returns the table data), and a kh_pm window answer that
                               arrives after a clear
clears under traffic           10 drain and FLR clears with back-to-back host accesses
enable during drain            CC.EN written back to 1 before ``drain_done_i``
FLR under traffic              BAR registers back to reset values
FLR and an MSI-X read          an FLR clear while an MSI-X read waits returns zero data
reset under traffic            reset at a random cycle, then an APB access and host read and
                               write in the first cycle after reset
doorbell collisions            an SQ tail doorbell with a head write of the same SQ and of
                               another SQ, in stage 0 and in stage 1, and a CQ head doorbell
                               with a tail write of its CQ. Both writes land, the flags follow,
                               and ``sq_nonempty_o`` is high three cycles after the handshake
doorbell before a clear        the ``doorbell_before_clear`` case below, at the end of the run
============================== ====================================================================

At the end of the full run the test fails if any of these counts is zero:
accepted doorbells, doorbells refused as an invalid register and as an invalid
value, dropped events, MSI-X requests, window accesses, FLR clears, head writes
from kh_sqarb and tail writes from kh_cpl, W beats applied after a controller
reset clear that followed their handshake, and W beats discarded by an FLR
clear. It also fails with fewer than three clears. The aborted window answer,
the kept MSI-X read and the aborted MSI-X read are not counted at the end, and
each is required by its own phase (clear aborts, and FLR and an MSI-X read).

With ``+case=NAME`` the testbench runs one directed case alone after reset.
Each times a clear from a W handshake at the port and checks the outcome that
``doc/interface.rst`` gives for a beat accepted before the clear, independently
of the register model.

========================= ==========================================================
Case                      What it checks
========================= ==========================================================
``doorbell_before_clear`` an SQ tail doorbell accepted two cycles before the clear
                          of a CC.EN drain leaves no doorbell event, and one
                          accepted in the cycle before the clear leaves exactly one
                          invalid doorbell register event for its queue, and in both
                          PTR_SQ of the queue reads zero after the clear (test
                          ``regs_db_before_clear``)
``first_doorbell``        from the random register file contents of power-up,
                          every PTR_SQ and PTR_CQ reads zero, and the admin SQ
                          doorbell rung as soon as its create is taken is accepted
                          against head 0, raises ``sq_nonempty_o`` and shows in
                          PTR_SQ (test ``regs_first_doorbell``)
``write_before_flr``      a CC write accepted in the cycle before an FLR clear reads
                          0 after it, and an MSI-X table write accepted in the cycle
                          before an FLR clear does not reach kh_irq after it (test
                          ``regs_wr_before_flr``)
========================= ==========================================================

The intake check, the model and the assertions at the end of kh_regs_bar were
run against deliberate test bugs, each applied to a copy of the RTL and never to
the product, with ``regs`` in the default build (seed 11). Each row gives the
first check that failed. Where the testbench stopped first, that check was
turned into a message on a copy of the testbench and the run repeated, to show
that the assertion fires as well.

============================================ ===================================================
Deliberate test bug (copy only)              First failure
============================================ ===================================================
W ready behind any accepted AW, as before W  intake check, a W beat at 0020h taken 2 cycles
ready followed the engine                    after its handshake (cycle 36)
every clear drops MSI-X answers, as before   model, an R beat of the MSI-X window without an
only an FLR clear did                        answer (cycle 19,015)
W ready without the B room term              assertion that a beat outside the MSI-X window is
                                             taken in the cycle after its handshake
one W beat too many counted for each burst   assertion that no W handshake comes with an AW
                                             take
W ready from the engine state alone          the same assertion
W ready also while the engine is idle        assertion that a W handshake comes only for the
                                             engine's write burst with beats left
a write burst ends one beat early            model check that no read is taken while a write
                                             burst is unfinished, and with that check turned
                                             into a message, the assertion that only the
                                             engine's write burst has beats in the intake
============================================ ===================================================

These runs used the testbench from before its model applied W beats from the
port handshake, and they have not been repeated with the current one. The RTL
from before the FLR discard, run on a copy with the current testbench, fails
``regs`` at cycle 19,931 and ``regs_seed3`` at cycle 21,495. In both runs a
doorbell beat held at an FLR clear is taken after it and raises a doorbell
event that the model does not expect.
