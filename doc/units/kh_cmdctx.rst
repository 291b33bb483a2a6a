kh_cmdctx
=========

kh_cmdctx takes every submission entry that kh_sqarb fetches, gives it a tag,
checks its fields and either completes it at once with an error status or
dispatches it: I/O commands become walk jobs for kh_ptrwalk and media jobs for
kh_media, and admin commands go to firmware through a mailbox. It then
collects the done and error events of each command from six units and retires
the command to kh_cpl when its host phase and its media phase are both done.
Firmware reaches the unit through window 1 for the mailbox, completions,
transfers of firmware slots, aborts, the namespace table and MDTS.

The unit is split into these modules:

================  ===========================================================
Module            Job
================  ===========================================================
kh_cmdctx         top, input gating and the walk job merge
kh_cmdctx_entry   entry pipeline, checks and dispatch
kh_cmdctx_mjob    media job store, its order queues and class weights
kh_cmdctx_tagq    order queue of tags in a single-port RAM
kh_cmdctx_tags    tag pool
kh_cmdctx_cid     CID table
kh_cmdctx_ctx     context RAM and its port arbiter
kh_cmdctx_retire  tag state pipeline, per-tag flops and firmware transfer state
kh_cmdctx_event   event register and the arrival order of the event ports
kh_cmdctx_walk    Read and Write walk order queues, walk job RAM and pick
kh_cmdctx_cpl     retire queue, error RAM and completion path
kh_cmdctx_abort   abort by SQID and CID
kh_cmdctx_fw      firmware window, mailbox and admin entry store
================  ===========================================================

Entry pipeline
--------------

Entries arrive on two ports, one for admin entries (``sqe_i[SqeAdmin]``) and
one for I/O entries (``sqe_i[SqeIo]``). The two entry ports and each of the six
event ports end in a one-place register, and each port's ready is a flop. The
ready rises only in the cycle after the sender offered a transfer, and only if
the register will be empty then. The I/O port also needs an I/O tag offered in
the next cycle. Only the held I/O entry takes I/O tags, so that tag is still
there when it moves on, and an I/O entry is never taken at the port without
one. An admin entry is taken at its port without a tag and waits for one in its
register, where it holds up no I/O entry. Each port takes at most one transfer
every two cycles, and every entry and event reaches the logic behind it one
cycle after its handshake.

An entry is taken from its register when a tag of its kind is ready and the
pipeline advances, the admin entry first when both can go. It then moves through three stages that advance together,
because the last stage writes the CID table, the context and the outputs in one
cycle.

=====  ====================================================================
Stage  Work
=====  ====================================================================
take   take a tag, start the CID table read of the entry's set
S1     decode, namespace lookup, field checks, SLBA + NLB low half, NLB + 1
S2     register the CID ways, compare for a duplicate and pick a free way,
       host length (one add), SLBA + NLB high half, chunk count
S3     range and MDTS compares, status, then commit: CID insert, context
       write, completion of a failed entry or dispatch
=====  ====================================================================

S3 commits only when every output queue has room, so the commit enable never
waits on the compares of S3. The CID table has one port, so an entry cannot be
taken in the cycle in which S3 inserts the entry ahead of it. The pipeline therefore takes one entry per
cycle while entries fail and one every two cycles while they pass, far above
the one command per 128 cycles that 4 KiB transfers need.

An entry that waits in its register for a tag does not keep ``busy_o`` high,
because the tag return that lets it move also wakes the unit. Because each
kind has its own port and register, a pending queue delete or abort is never
held up behind I/O entries that wait for I/O tags, and I/O entries keep moving
while admin entries wait for admin tags.

Checks
------

Admin entries are only checked for a duplicate CID. The checks of an I/O
entry are made in parallel and the first failing one in this order gives the
status. Every failed entry is completed at once with DNR set, is not entered
in the CID table and moves no data.

===  =================================================================  =====================================
No.  Check                                                              Status
===  =================================================================  =====================================
1    opcode other than Flush, Write, Read, Write Zeroes, DSM            Invalid Command Opcode (00h/01h)
2    FUSE nonzero                                                       Invalid Field in Command (00h/02h)
3    PSDT 11b, or PSDT nonzero in the lean build                        Invalid Field in Command
4    NSID 0, above the namespace count, FFFFFFFFh, or not valid         Invalid Namespace or Format (00h/0Bh)
5    PRINFO: PRCHK nonzero on a PI type 0 namespace; in the lean build  Invalid Field in Command
     any PRINFO bit (Read, Write, Write Zeroes)
6    PRP1 not dword aligned (Read, Write, DSM with PSDT 00b)            PRP Offset Invalid (00h/13h)
7    CID of a tracked command in flight on the same SQ (see             Command ID Conflict (00h/03h)
     doc/interface.rst, window 1)
8    SLBA + NLB at or beyond the namespace size, or past 2^64           LBA Out of Range (00h/80h)
     (Read, Write, Write Zeroes)
9    host bytes above 4 KiB << MDTS (Read, Write)                       Invalid Field in Command
===  =================================================================  =====================================

Flush with NSID FFFFFFFFh is refused with Invalid Namespace or Format,
because a media job names one namespace. Firmware must therefore report in
Identify Controller that Flush does not take the broadcast NSID. PRACT on a
namespace of PI type 0 is ignored. The MDTS limit counts host-stream bytes, so
it includes the 8 bytes per block of extended metadata when they travel in
the host buffer.

Tags
----

Tags 0 to ``Cfg.admin_tags`` - 1 serve admin entries and the rest serve I/O
entries. Each kind has a free vector and a ``kh_rr_arb`` that picks a free tag
into a prefetch register, so a tag is offered every cycle and a returned tag
is reused as late as possible. A tag is taken at entry and freed only by
``tag_ret_i`` from kh_cpl after the completion entry's write response. Tag
returns are always taken, but a returned tag can wait in the fence below
before it is free again.

Tag return after a cancelled Write
----------------------------------

A tag goes back to the free pool only when nothing of its previous use can
still reach kh_media: no request, no fill and no status. Requests and statuses
meet this through the media phase, which is done only when every sent request
has its status and none is queued. Fills do not. When a Write or a DSM is
cancelled, kh_media reports its media phase done once its sent requests have
their statuses, while chunk ends of the command can still be in kh_pi, in port
0 of kh_buf or on their way to kh_media as fills. Such a fill would be counted
for the next command on the tag.

A tag whose last use was a Write or DSM with its cancel bit set when it
retired is therefore held in a fence when kh_cpl returns it. The fence
follows the path in three segments, each of which keeps the order of what
passes it and has one exit. The unit counts the items in each segment from
the inputs below, which kh_nvme takes from the handshakes and unit outputs of
the same cycle, without registers:

=====================  ====================================  =======================================
Segment                Enters                                Leaves
=====================  ====================================  =======================================
kh_pi, write side      ``pi_chunk_in_i``: a beat with        ``pi_chunk_out_i``: a beat with
                       ``last`` from kh_dmard                ``last`` to port 0
port 0 of kh_buf       ``pi_chunk_out_i``                    ``buf_chunk_out_i``: port 0 pops the
                                                             chunk end (hand-off, free or firmware
                                                             check)
fill path              ``buf_fill_out_i``: that pop hands    ``media_fill_out_i``: the fill leaves
                       the slot on                           kh_media's fill queue, issued or freed
=====================  ====================================  =======================================

Returned tags are collected in a pending vector and moved through the fence
as a batch. A batch starts when no batch is in the fence, with the pending
tags and those returned in the same cycle. Each step loads a countdown with
its segment's count, less the segment's exit of the same cycle, and waits for
that many exits. The step moves on in the cycle after its countdown reached
zero, so an item that left the segment before is already counted in the next
one. After the fill path the batch is freed into the pool, which is a bitmap
and takes any number of tags in one cycle.

The steps are enough because kh_dmard reports the host phase of a stream done
only after the stream's last chunk end has left it, and a command retires
only after its host phase. When the tag returns, every chunk end of the old
use is on the path or gone, and items that enter later are behind it. A
countdown loaded with a segment's count can only reach zero after every item
that was in the segment has left it. kh_media moves a fill whose job has not
arrived to the back of its queue, which is not counted as a leave. A fill of
a fenced tag never goes round, because its cancel bit is still set, so it is
freed when it reaches the head, and no fill that arrived after the load can
leave before it. The fenced tag keeps its cancel bit, which is cleared only
when the tag's next command commits, so port 0 and kh_media free any chunk of
the old use that they meet during the fence.

A tag waits for at most the batch ahead of it and its own batch, so it is
free again after at most 2 x (4 + 8 + 8) = 40 exits of the segments that it
waits on, plus 8 cycles for the step moves. The counts are asserted to stay
within 4 chunk ends in kh_pi, 8 in port 0 and 8 fills, and an assertion in
kh_cmdctx_tags checks the 40 exits and 8 moves for every fenced tag. An exit
comes at least once per chunk time while the path is not held (136 cycles,
130 beats of a 4160-byte chunk and its metadata at one beat per cycle), so
the wait is at most 5,448 cycles in which the path is not held. The path is
held, and these cycles are not counted, while port 0 waits for a write slot,
while the head of kh_media's fill queue waits for the media request stream,
and while kh_pi holds the final beat of a failed chunk until this unit takes
its error event, which can wait for firmware to read XFER_EVT.

The counts follow other units' handshakes, so this unit must run in every
cycle in which one of them moves. A Write's chunk ends enter kh_pi while the
command is in flight, which keeps ``busy_o`` high, and ``busy_o`` stays high
while any count is not zero or a tag is fenced. kh_nvme asserts that the
unit's clock runs in every cycle with a count event outside a drain. In a
drain the clock may stop while the path still moves, so an exit that finds
its count at zero is ignored there. The clear that ends every drain frees
every tag, fenced or not, and zeroes the counts with the path.

* A Write aborted while one of its chunks waits as a fill behind fills of
  another command: kh_media reports done without that chunk, the command
  completes with Command Abort Requested, and its tag is fenced. The fill is
  freed in kh_media while the cancel bit is still set, and the tag is free
  again once the fills counted ahead of it have left.
* A Write cancelled with nothing on the path leaves the fence four cycles
  after its return.
* A Read, Flush, Write Zeroes, admin command or Write that was not cancelled
  is not fenced. A Write that was not cancelled has a status, and so a fill,
  for every chunk before it is done.

The retire stage keeps one bit per tag, set at commit for a Write or DSM, and
marks the tag at retire when its cancel bit is set. The tag pool keeps the
mark per I/O tag, the pending and batch vectors, the three counts and the
countdown. kh_nvme asserts that no port 0 chunk header and no fill names an
I/O tag that is free in the pool.

CID table
---------

The table has 256 sets of four ways, one ``kh_sram_sp`` of 256 x 33 bits
(SQID, CID, tag) per way, and a valid bit per way in flops. The set is the
XOR of CID[7:0], CID[15:8] and the SQID with its nibbles swapped. The entry's
lookup reads the four ways as it is taken. Entries inserted after that read
are compared from a history of the last three inserts and from the entry in
S3, so back-to-back entries with one CID are caught. An entry that passes
every check is inserted into the first free way. A full set leaves the
command untracked, which only means that an abort of it reports "not
aborted". The entry is freed when its completion is queued for kh_cpl.

Storage
-------

==================  =============  =====================================================
Store               Size           Contents
==================  =============  =====================================================
context RAM         512 x 52       SQID, CQID, CID, opcode, tracked flag, CID set and way
tag state RAM       512 x 6        host done, media done, walk job pending, Write or
                                   DSM, error seen, media job taken
error RAM           512 x 15       first error status
retire queue        512 x 10       tags with both phases done, with their error flag
walk job RAM        512 x 251      walk job of a Read, Write or DSM until it is sent
media job RAM       512 x job      media job of an I/O command until kh_media takes it
order queues        10 x 512 x 10  media jobs by kind and SQ class, ready Write
                                   and DSM walk jobs, ready Read walk jobs (tags)
admin entry store   8 x 512        the 64-byte admin entry, by admin tag
per-tag flops       6 x 512        in flight, cancel, Read ready, Write ready, and
                                   queued in the Read or the Write queue
fence flops         3 x 504        cancelled-Write mark, pending and batch vectors,
                                   per I/O tag
==================  =============  =====================================================

The context, tag state and error RAMs and the queues are ``kh_rf_1r1w``
register files. The commit owns the write port of the context RAM, and
completions and then aborts share its read port. The walk job, media job and
admin entry stores are ``kh_sram_sp`` with one port. Firmware transfer state
(busy and the first transfer error) is kept per admin tag in flops.

Dispatch
--------

=================  ===========================================================
Command            Dispatch
=================  ===========================================================
Read               media job; the walk job is ready on EvChunk0Ready
Write              media job; the walk job is ready once kh_media has taken
                   the media job, so that its fills find a context
DSM                like a Write, with a walk job of (NR + 1) x 16 bytes into
                   one slot and a media job with ``nlb`` = NR,
                   ``num_chunks`` = 1 and ``dealloc`` = AD
Flush              media job, host phase done at once
Write Zeroes       media job with ``dealloc`` = DEAC, host phase done at once
admin              mailbox
=================  ===========================================================

The host length of a Read or Write is (NLB + 1) blocks of 512 or 4096 bytes,
plus 8 bytes per block when the format has 8 bytes of metadata and PRACT does
not make the controller insert or strip the PI. ``num_chunks`` is NLB + 1 for
4 KiB blocks and NLB / 8 + 1 for 512-byte blocks. PRACT, PRCHK, EILBRT (CDW14)
and ELBAT and ELBATM (CDW15) are passed on for Read, Write and Write Zeroes
and are zero otherwise. In the lean build the PI and SGL logic is not
generated and these fields are zero.

Parked jobs
-----------

The commit writes each job by tag and waits for neither kh_media nor a
walker, so S3 stops only for the failure queue and the mailbox. Jobs leave
in commit order, which is fetch order, within each order queue:

=================  ==============================  ==========================================
Queue              Pushed                          Leaves when
=================  ==============================  ==========================================
Read media (4)     commit of a Read, by SQ class   ``media_room_i[0]``, class chosen as below
other media (4)    commit of any other I/O         ``media_room_i[1]``, and for Flush and
                   command, by SQ class            Write Zeroes also ``media_room_i[2]``
Write walk         Write or DSM walk job ready     the walk job output has room, in turn
                                                   with the Reads
=================  ==============================  ==========================================

The class of a command is the class of its SQ (``sq_prio_i``) in weighted
round-robin mode and 0 in round-robin mode. Within a kind, the store serves
the urgent queue first and then high, medium and low by credit, with the
weights and the reload rule of kh_sqarb (``arb_set_i``), one credit per job
sent and separate credits per kind. Commands that wait for a media context
are therefore served in the order that kh_sqarb would give them if they were
still in their SQs.

An order queue (kh_cmdctx_tagq) keeps tags in a register file of 512
entries with one head register. A push into an empty queue goes straight to
the head. Otherwise the push is written to the file, and the next tag is read
when the head is free and taken in the next cycle, so a queue pops at most
every second cycle. The file is read only while it holds an entry written in
an earlier cycle. Each queue holds at most one entry per tag, so a push never
waits.

The media store alternates between the two kinds. A head whose kind has room is read from the media job RAM and offered on
``media_job_o`` until kh_media takes it, and only one job is between the pick
and kh_media, so the room it was picked with still holds when it is offered.
The commit write has the RAM port, and a pick waits for a cycle without it.
A committed job whose kind has nothing parked and has room skips its queue
and goes straight to the offer register, so it reaches kh_media in the cycle
after its commit, and it uses no class credit.
A head of any class whose tag is cancelled is dropped first, and its media
phase is marked done as kh_media would mark it for a cancelled job. The store
picks and drops nothing while the tag state pipeline still holds a job taken
by kh_media or dropped, which lasts a few cycles, and sends a committed job
straight to the offer register unless two taken jobs are held.

A Write or DSM walk job becomes ready one cycle after kh_media takes its
media job, and is queued then, so it keeps the order of the media jobs. A
tag whose old entry is still queued is not pushed again. The head is issued
from the walk job RAM only if its command is a Write or DSM that still waits
for a walk job that is ready and is not cancelled, and is dropped otherwise,
so an entry left by a cancelled command whose tag was reused serves the new
command early, never before it is ready. A Read walk job becomes ready on
EvChunk0Ready and is queued then in a Read order queue, so Reads get their
walk jobs in the order in which their chunk 0 became ready. The Read queue
follows the rules of the Write queue: a tag is queued at most once, and a
head whose command is cancelled or no longer waits for its walk job is
dropped, in a drain too. The two queue heads take turns for the one read
port of the walk job RAM. Walk jobs from kh_cmdctx_walk and from firmware transfers are merged
round robin into a two-entry queue.

Events and retire
-----------------

Each of the six event channels is a valid/ready input, and the oldest event
waiting in the port registers is taken into a register, one per cycle, so
events of one command from different sources keep the order in which the
ports took them. Events taken in one cycle go in source order. Events of
admin tags are served in that register. Every change to the state of an I/O tag is an operation (op) of
a three-stage update pipeline on a tag state register file of one entry per
tag (host done, media done, walk job pending, Write or DSM, error seen, media
job taken):

=====  ====================================================================
Stage  Work
=====  ====================================================================
S0     take one op, read the entry of its tag, keep the S2 write of the
       same tag that the read misses
S1     register the entry, taking the S2 write of the same tag if there is
       one, else the write kept at S0, else the read data
S2     apply the op, write the entry back, and set the flops, the error
       RAM, the retire queue and the walk job output
=====  ====================================================================

The ops and the order in which S0 takes them, one per cycle:

=====  ===========================  =========================================
Order  Op                           Source
=====  ===========================  =========================================
1      commit of an I/O entry       entry pipeline, never waits
2      abort that waited 4 cycles   kh_cmdctx_abort
3      event that waited a cycle    event register
4      media job dropped            one-entry register
5      media job taken by kh_media  queue of two; kh_cmdctx_mjob picks and
                                    drops nothing while a job is held
6      walk job pick                Write or Read queue head
7      event                        event register
8      abort                        kh_cmdctx_abort
=====  ===========================  =========================================

Two ops of one tag in one cycle are therefore taken one after the other, and
the later one sees the earlier one's result through the forwarding. An error
event and an abort of one command that meet in one cycle are taken error
first, so the error is the first error and the abort reports an earlier
error. Every effect at S2 except the commit needs the tag's in-flight flop,
which the commit's own S2 sets after it has written the whole entry. The
register file is never reset, because no entry is read as valid before it was
written for the command on its tag.

* EvHostDone and EvMediaDone set the phase bits of a tag in flight.
* EvError sets the cancel bit and, if the tag has no error yet, writes the
  status into the error RAM. The first error wins. Every source must send a
  command's error events before the done event of its last phase. A later
  error can miss the completion, because the command may already have
  retired, and once the tag is reused it would be taken for the next
  command. kh_media, kh_dmawr, kh_dmard, kh_ptrwalk, kh_pi and port 1 of
  kh_buf keep this order by construction (see their unit documents). Errors
  and done events of one source pass the event register and the pipeline in
  the order they arrive. An assertion fails when an error arrives for an I/O
  tag that is not in flight or has both phases done, or for an admin tag
  without a running transfer, unless the command already has an error.
* EvChunk0Ready of a Read marks the tag as ready for its walk job, unless the
  command is cancelled or a drain runs, in which case its host phase is done
  at once. The event never waits for the walk job, because the walkers that
  the job needs are freed by events that arrive through the same register.
* A Read, Write or DSM that is cancelled or drained before its walk job is
  sent has no host phase, so its host phase is marked done at the S2 that
  finds its media phase done and the command cancelled or a drain running.
  In a drain, the Read queue hands each ready Read to the pipeline once
  without sending its job, so a Read whose media phase was done before the
  drain also ends.

A walk job is picked at S0 from the flops below, read from the walk job RAM
at S0, registered at S1 and offered at S2 only if the command still waits for
it and is not cancelled. A Write queue head that is cancelled or whose tag no
longer holds a ready Write is dropped without a slot.

The S2 that finds both phases of a tag done pushes the tag and its error flag
into the retire queue and clears the in-flight flop, so a tag is queued at
most once and a queue of one entry per tag never fills. The completion path
takes one entry every second cycle, reads the context and, when the command
had an error, the error RAM, and sends ``cpl_req_o`` with the first error or
success. The CID entry is freed as the completion is queued.
``cancel_o[tag]`` is a registered level that is cleared when the tag's next
command commits.

=================  =========================================================
Flops per tag      Why they are not in the register file
=================  =========================================================
in flight          validity of the entry and ``busy_o``
cancel             ``cancel_o`` goes to kh_media, kh_buf and the job store
Read ready         read at the Read queue head and written at three places
Write ready        read at the Write queue head and written at three places
queued             each walk queue holds one entry per tag
=================  =========================================================

``media_cancel_o`` is high while any I/O command in flight whose media job
kh_media has taken is cancelled and its media phase is not yet done. A count
of such commands is updated at S2 from the old and new state of the op's tag,
and the output is registered from the count. The top level adds it to the
wake of kh_media, which reads the cancel bits of its contexts only while its
clock runs (see Cancel drain in kh_media).

For an admin tag, EvHostDone ends a firmware transfer and EvError sets the
cancel bit and records the transfer's first error.

Abort
-----

An abort from the window looks up the CID table, reads the context of the
tag it found and compares SQID and CID. It then passes the tag state
pipeline, and its S2 sets the cancel bit and the Command Abort Requested
status only if they matched, no context write to that tag came from the
context read up to and including that S2 cycle, and the tag is still in
flight there. A new command on the tag always writes its context, so this is
a generation check of the abort's tag in the same pass that sets the bit.
Otherwise it reports "not aborted", so a tag that retired and was given to a
new command in between is never cancelled by mistake. An aborted command
completes with Command Abort Requested once its phases are done. If the
command already had an error, the abort still cancels it, the command
completes with that error, and the result says so.

Firmware window
---------------

Window 1 holds the registers below. Accesses are 32-bit. Byte strobes apply
to the read/write registers, and an unmapped offset is answered with an error.
The last column of the table lists the fields.

======  ===============  ======  =================  ==========================================================
Offset  Name             Access  Reset              Fields
======  ===============  ======  =================  ==========================================================
000h    MBOX_STATUS      RO      0                  [0] mailbox not empty, [1] transfer event pending,
                                                    [15:8] mailbox entries, [23:16] transfer events
004h    MBOX_HEAD        RO      0                  [8:0] tag, [23:16] SQID, [31] valid
008h    MBOX_POP         WO      -                  any write takes the head entry; firmware then holds it
00Ch    EPOCH            RO      0                  [7:0] enable epoch, incremented by every clear
010h    CPL_TAG          RW      0                  [8:0] tag of the completion
014h    CPL_DW0          RW      0                  [31:0] DW0 of the completion
018h    CPL_STATUS       RW      0                  [7:0] SC, [10:8] SCT, [12:11] CRD, [13] M, [14] DNR
01Ch    CPL_GO           WO      -                  [7:0] epoch; posts the completion of CPL_TAG
020h    XFER_CTRL        RW      0                  [8:0] tag, [22:16] firmware slot, [24] to host
024h    XFER_LEN         RW      0                  [12:0] bytes, 1 to 4096
028h    XFER_GO          WO      -                  [7:0] epoch; starts the transfer of XFER_CTRL
02Ch    XFER_EVT         RO      0                  [8:0] tag, [30:16] status, [31] valid
030h    XFER_EVT_POP     WO      -                  any write takes the head transfer event
034h    ABORT_ID         RW      0                  [7:0] SQID, [31:16] CID
038h    ABORT_GO         WO      -                  [7:0] epoch; starts the abort of ABORT_ID
03Ch    ABORT_RESULT     RO      0                  [0] done, [1] busy, [2] not aborted, [5:4] reason
                                                    (0 aborted, 1 CID not found, 2 mismatch or not in
                                                    flight, 3 earlier error), [24:16] tag
040h    OP_STATUS        RW1C    0                  refused operations: [0] stale completion, [1] stale
                                                    transfer, [2] stale abort, [3] bad completion, [4] bad
                                                    transfer, [5] pop of an empty mailbox, [6] refused
                                                    format, [7] abort while busy
044h    IRQ_EN           RW      3h                 [0] mailbox, [1] transfer events
048h    MDTS             RW      Cfg.mdts_default   [3:0] log2 of the limit in 4 KiB pages
04Ch    ADM_STATE        RO      0                  [7:0] admin tags held by firmware, [15:8] admin tags
                                                    with a transfer running
080h    NS_SIZE_LO(n)    RW      0                  size of namespace n in blocks, bits [31:0];
        + 10h x n                                   n = 0 to 7 for NSID n + 1
084h    NS_SIZE_HI(n)    RW      0                  bits [63:32]
088h    NS_FMT(n)        RW      0                  [0] valid, [1] PI first, [3:2] PI type, [4] 8 bytes
                                                    of metadata, [5] 4 KiB blocks
100h    MBOX_ENTRY(w)    RO      -                  word w (0 to 15) of the head entry; 0 when empty
        + 4h x w
======  ===============  ======  =================  ==========================================================

``irq_o`` is high while the mailbox holds an entry or a transfer event waits,
each as enabled in IRQ_EN.

You handle an admin command as follows. Read MBOX_HEAD, read the 16 words of
the entry, and write MBOX_POP. To move data, write XFER_CTRL and XFER_LEN and
then XFER_GO with the epoch read from EPOCH. The transfer runs on a walker
against the command's own data pointers, like a chunk of a Read or a Write,
and its end appears in XFER_EVT with the first error of the transfer or
success. Finally write CPL_TAG, CPL_DW0 and CPL_STATUS, then CPL_GO with the
epoch. The completion goes to kh_cpl with the SQID, CQID and CID of the
context.

A go write is refused, and its bit set in OP_STATUS, when its epoch is not
the current one or when its tag is not an admin tag held by firmware. A
completion is also refused while a transfer of the tag runs, and a transfer
is refused while another one runs or when its length is outside 1 to 4096.
A CPL_GO or XFER_GO write waits before it answers while the previous
completion or transfer job has not been taken.

Each go also needs its own set-up: CPL_TAG, CPL_DW0 and CPL_STATUS for
CPL_GO, XFER_CTRL and XFER_LEN for XFER_GO, and ABORT_ID for ABORT_GO, each
written with at least one byte strobe since the last clear and the last
accepted go of that kind. One arm bit per staging register holds the mark.
The clear and the accepted go empty them, and a go without its set-up is
refused as stale after the epoch and tag checks. An operation set up before a
clear is therefore refused after it even when its epoch value matches again
after 256 clears.

A namespace format with metadata is refused in the lean build, and a format
with a PI type but no metadata is refused in both builds. A refused format
keeps the old one and sets OP_STATUS bit 6. The namespace table and MDTS are
read live by the checks, so change them only while no command uses the
namespace. They and IRQ_EN are kept across a clear.

Flow control, drain, clear and reset
-------------------------------------

Every output is valid/ready with a registered queue in front of it, and
every input is held off until the first cycle after reset. ``busy_o`` is high
while an I/O command is in flight between its tag and its retire, while the
pipeline, a queue, the event stage, the completion path, an abort or a
firmware transfer holds work, while an event waits in a port register, while
an entry register holds an entry that can move on, and while a window access
runs. Admin commands held by firmware, in the mailbox or popped, do not keep it
high.

During a drain (``pm_ctl_i.drain``) no entry is taken from the second drain
cycle on, and no Read walk job is sent. An entry taken in the first drain cycle,
when the port ready was loaded without the drain, goes down the pipeline with
its tag like an entry already there. kh_pm raises the drain at least two cycles
before the clear, so no entry is taken in a clear, and an event is taken in a
clear only if its sender offered it in the cycle before. An entry held in its
register when the drain starts still moves into the pipeline once a tag of its
kind is free, or waits there for the clear. An I/O entry that reaches S3 during the drain is completed with Command
Aborted due to SQ Deletion, which kh_cpl discards. Commands already
dispatched finish what was issued, and a phase that completes still reports
done. kh_media drops the media requests that it had not offered when the drain
began, so the media phase of such a command never reports done, and the clear
ends the command. Because kh_ptrwalk starts no walker and kh_media takes no job
during a drain, no parked job is picked, dropped or issued, and a job already
offered stays offered until the clear. In a drain ``busy_o`` therefore counts
only work that moves on by itself (the pipeline, events, retire, completions,
aborts, window accesses and a job RAM read in flight) and not the commands in
flight or the parked and offered jobs,
whose remaining work is held by other units or dropped by the clear. ``clr_i`` returns all
control state to reset, frees every tag, empties the mailbox and increments
the epoch. ``rst_ni`` also resets the window settings.

Tests
-----

The testbench in ``dv/unit/cmdctx`` drives entries, events from all six
sources, tag returns with random gaps and the five fence inputs from a model
of the path, holds back every output at random,
and serves the window as firmware. Its reference model computes the check
status, the jobs and the completion of every entry independently from the
entry and its own copy of the namespace table, and tracks the CID table
occupancy per set. Because jobs leave by kind and not in entry order, it
learns the tag of each passing I/O entry from the commit of the entry stage
through a hierarchical reference, and it checks that the media jobs of each
kind leave in commit order, passing over only cancelled commands. It checks
every job and completion field, that a command
retires only after both phases were reported, that each command completes
exactly once, the cancel level at each completion, that its stimulus
sends no error event after both done events of a command, that ``busy_o`` is high
while I/O commands are in flight and low when idle, and that no port is
active in reset. In every cycle it compares the three fence counts with the
chunk ends on its path model, and outside a drain it checks that ``busy_o``
is high while the path holds any. Firmware completions must not be refused. A cycle watchdog ends a hung run. Every test runs in both
builds from random initial state.

=====================  ====================================================
Test                   Checks
=====================  ====================================================
cmdctx_checks          each check and its status at the edges (LBA range,
                       64-bit overflow, MDTS, PRINFO, PRP offset, NSID,
                       duplicate CID on one SQ and not across SQs), then
                       1500 entries with random faults
cmdctx_tags            all 504 I/O tags in use stalls I/O; an admin entry
                       passing an I/O entry that waits for a tag; the admin
                       reserve; I/O entries passing two admin entries that
                       wait for a tag, the second on its port
cmdctx_dispatch        800 valid commands of every opcode and format,
                       with the room inputs drawn at random; media jobs
                       of each kind leave in commit order
cmdctx_retire          phase orders, errors from every source, first error
                       wins, a Read cancelled before or after chunk 0, host
                       and media done of one tag in one cycle, 300 commands
                       finishing while completions are held back
cmdctx_fence           Flushes hold all but 4 I/O tags while 1200 Writes
                       and DSM with errors and aborts run on the rest and
                       other chunk ends fill the path in most cycles, then
                       40 cancelled Writes with the path stopped for 2000
                       cycles; no tag is reused while a chunk end of its
                       cancelled old use is on the path, and every fenced
                       tag is free within 5,448 cycles
cmdctx_walk_order      Read walk jobs in the order of chunk 0, with chunk 0
                       of 8 to 32 Reads arriving in falling tag order while
                       the walk job output is held, then 300 Reads with
                       errors after chunk 0 and the output held back
cmdctx_abort           hit, miss, after completion, earlier error, a queued
                       Write aborted with Writes behind it, the tag reuse
                       race swept over 40 timings with one tag free, and an
                       abort held between its compare and its pass while its
                       tag retires and is reused, over 48 offsets
cmdctx_mailbox         entries, all 16 words, transfers both ways with and
                       without errors, completions, every refusal, irq_o
cmdctx_epoch           stale completion, transfer and abort refused after
                       a drain and clear, traffic afterwards; operations
                       set up on a held tag, then 256 clears, the same tag
                       held again and the go writes with the wrapped epoch
                       refused, a go with only part of its set-up refused
cmdctx_drain           entries refused in a drain, an entry in the
                       pipeline, Reads without chunk 0, ``busy_o`` falling
                       with Write jobs still parked, Reads with their media
                       phase done that wait for a walker, every tag free
                       after the clear
cmdctx_random(_seed3)  all of the above mixed, with aborts, admin traffic
                       and the path model, then a drain and clear and a
                       reset, each in mid traffic with chunk ends on the
                       path, and an entry in the first cycle after the reset
cmdctx_random_idle     cmdctx_random with ``+idle_rand``: after each phase
                       chunk ends of retired commands stay on a slow path
                       with no command in flight, so that only the fence
                       counts keep ``busy_o`` high
=====================  ====================================================

The following deliberate test bugs were applied to a copy of the RTL, never
to the design, to show that ``cmdctx_fence`` catches a fence that opens early:

===============================================  ==============================
Deliberate test bug in kh_cmdctx_tags            Result of ``cmdctx_fence``
===============================================  ==============================
batch freed after port 0, fill path skipped      fails: tag reused with a
                                                 chunk end of its old use on
                                                 the path
step moves in the cycle of its last exit, so     fails the same way
the next count misses that item (FE-1)
===============================================  ==============================

Limits
------

* An abort that arrives while its command is still in the entry pipeline
  reports "CID not found", which the NVMe Abort definition allows.
* A late EvChunk0Ready that arrives after its command retired and its tag
  was given to a new Read would start that Read's walk job early. kh_media
  must send EvChunk0Ready before EvMediaDone of the same command.
* The tag fence relies on kh_dmard sending the host done of a stream only
  after the stream's last chunk end has left it, on kh_pi and port 0 keeping
  stream order and passing every chunk end once, and on a fill of a cancelled
  tag never going round in kh_media's fill queue. The unit testbench models
  the three segments as ordered queues and checks that no tag is given to a
  new command while a chunk end of its cancelled old use is on them.
  ``top_stale_fill`` checks the fence at the top level.
