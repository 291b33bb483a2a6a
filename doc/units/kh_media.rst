kh_media
========

kh_media turns media jobs from kh_cmdctx into requests on the media request
stream, takes the back end's statuses in any order, and moves buffer slots
between kh_buf, the back end and the walkers. For a Read it allocates a slot
per chunk, keeps up to ``Cfg.rd_lookahead`` (8) chunks ahead of the walker,
and hands the ready chunks to the command's walker in chunk order. For a
Write it turns each filled slot from kh_buf port 0 into a request and frees
the slot on its status. Flush, Write Zeroes and Dataset Management send one
request per command. The unit reports errors, chunk 0 of a Read and the end of
each media phase to kh_cmdctx.

================  ===========================================================
Module            Job
================  ===========================================================
kh_media          job intake, allocation answers, request stream, cancel
                  drain
kh_media_alloc    pick of the next read allocation
kh_media_fill     fill queue
kh_media_sts      status intake, status mapping and the READY scrub
kh_media_ctx      context state, tag map and counters
kh_media_issue    job table and request builder
kh_media_ops      slot operations toward kh_buf
kh_media_out      delivery to the walkers and events
kh_media_regs     firmware window 4
================  ===========================================================

Contexts
--------

Each accepted job takes one of 32 contexts. Reads may hold at most 24 of them
and the other opcodes at most 24, so neither kind can keep the other out. A
job waits on ``media_job`` while its kind has no free context.
``media_room_o`` tells kh_cmdctx which jobs can be taken: bit 0 a Read, bit 1
another opcode, bit 2 a Flush or Write Zeroes. A Flush or Write Zeroes is
taken into a one-entry register of its own, where it waits for the issue
queue after allocation answers and fills, so it never holds the job port.
Bits 0 and 1 are flops loaded from the next-state context counts and bit 2
from the next state of that register, so they already count a job taken in
the cycle before, and a job that kh_cmdctx offers with room is taken within
two cycles. All three bits reset to 1, the value that empty counts give. A tag map of
512 entries gives the context of each tag for fills, statuses and walker
binds. The static fields of the job (opcode, namespace, SLBA, NLB, format,
flags, PI seeds, chunk count) are written into a 32-entry job table, a
single-port RAM that only the request builder reads.

A field that is read for one context at a time sits in a ``kh_rf_1r1w``
register file of 32 entries (256 for the window slots), and only the flags
that every context needs in the same cycle stay in flops. The flags are
written from the new value of the field whenever one context is updated, never
recomputed from the whole table. A register file that two units read is held
once per reader and written to every copy.

===============  ====================  =======================================
Field            Storage               Meaning
===============  ====================  =======================================
alloc_next       register file         next read chunk to allocate, read when
                                       the allocation is sent
chunks           two register files    chunk count, read with alloc_next and
                                       with the status count
deliver_next     register file         next read chunk to deliver, read when
                                       the chunk is loaded for the walker
statuses         register file         statuses taken, read when a status
                                       reaches the head of its queue
window slot      three register files  slot of each window entry, read by the
                                       status match, the READY scrub and the
                                       delivery
error status     register file         first error, read when its event is
                                       loaded
window           flops                 8 entries of state (empty, waiting,
                                       ready, out) and last-chunk flag,
                                       indexed by chunk number modulo 8
allocation       flops                 more chunks to allocate, nothing
flags                                  allocated yet, chunks ahead of the
                                       walker, chunk 0 still in the window
delivery flags   flops                 more chunks to deliver, nothing
                                       delivered yet, window index of
                                       deliver_next
status flags     flops                 requests sent without a status, no
                                       status taken yet, every status taken
pending          flops                 requests queued or being built, not
                                       yet sent
cancel           flops                 the tag's ``cancel_i`` bit, sampled
                                       four contexts per cycle
===============  ====================  =======================================

A context that has not allocated, delivered or taken a status yet reads as
0 in that register file, because its entries are written only by answers,
deliveries and statuses. The allocation answer comes two cycles after the
allocation is sent at the earliest. The delivered chunk number and slot are
taken from their register files straight to ``rd_chunk_o`` in the first cycle
of the offer, and from registers after it, and the error status likewise to
``evt_o``.

A context is released once its done event is sent, its error and chunk-0
events are out, and it holds no slot and no queued request. One context is
released per cycle, and it closes in the cycle after it is picked, so room for
a new job shows on ``media_room_o`` two cycles after the release condition
holds. A taken job opens its context in the cycle after the take, and no job
is taken in that cycle. kh_cmdctx sees only room that comes later, never room
that is not there, because the counts behind ``media_room_o`` already hold the
job in the cycle of its take.

Read chunks
-----------

A read context may allocate chunk ``alloc_next`` while that chunk exists and
fewer than 8 chunks are between ``deliver_next`` and ``alloc_next``.
Contexts that hold a walker (after ``walker_bind``) win over the others, and
allocate their chunks from 1 onward once they are bound. A context without a
walker allocates only its chunk 0, the chunk that its walk job waits for, so
kh_media holds at most 4 x 8 + 20 x 1 = 52 read slots at the default size
(one walker context with chunks left per walker, 24 Read contexts). A
cancelled walker command can hold its MEDIA slots for one more back-end
latency after its walker has moved on, so the figure can be passed briefly.

kh_buf takes one allocation into a pending register, and kh_media sends the
next one only after the answer. A chunk 0 allocation is therefore sent only
when kh_buf is sure to grant it at once, because one that waited would hold
every walker allocation behind it. The two conditions are:

================================================  =========================
Condition                                         Meaning
================================================  =========================
held + delivered + 4 < 88                         the read class is below
                                                  the open limit
held + delivered + 4 + written + 4 + 4 < 128      a slot is FREE beyond
                                                  every slot that the read,
                                                  write and firmware paths
                                                  may take meanwhile
================================================  =========================

``held`` is the read slots in the window entries of every context,
``delivered`` the Read chunks handed to walkers that kh_buf port 1 has not
yet taken (``host_read_i``, one pulse per chunk read that is not a firmware
slot, drops included), and ``written`` the write and DSM slots that kh_media
has taken as fills and not yet freed. The first 4 covers the chunk reads that
port 1 has taken and not yet freed (two in its skid, the chunk it reads and
the one it has moved ahead), the second the write slots that kh_media does not
see (the slot held for port 0, the one it fills and two in its fill queue),
and the third the firmware cap. At the layout size the limits are 8 and 16
and the firmware cap is 2. A free of a chunk just read can still be in
kh_buf's allocator when the skid takes another, so a chunk 0 allocation can
wait there a few cycles, never for the host or the back end. kh_nvme asserts
that it is answered within 32 cycles. kh_media keeps ``busy_o`` high while
``delivered`` is not zero, because a pulse of ``host_read_i`` in a cycle
without a clock edge would be lost, and the top level also wakes the unit
with it.

On the answer the chunk's window entry records the slot and the chunk goes
to the request builder.

A status with code OK sends ``SlotSetReady``, and the entry becomes ready
when kh_buf takes that operation. Any other code frees the slot. A chunk is
delivered on ``rd_chunk`` when it is the command's next chunk, it is ready,
the command holds a walker and that walker has a free place for a ready chunk
(``rd_chunk_room_i``). The last condition keeps the one delivery register from
holding a chunk that its walker cannot take yet, which would stop the chunks
of every other walker behind it. Delivery of a later chunk waits for an
earlier one, so the walker sees chunk order although the back end finishes
chunks in any order. The entry is held until the walker takes the chunk.
``EvChunk0Ready`` is sent when chunk 0 becomes ready.

Writes and single requests
--------------------------

A fill from port 0 names the tag, chunk and slot. It becomes a Write request
for that chunk, or the DSM request for a DSM command, and the slot is freed
when its status returns. A fill whose job has not yet arrived is moved to the
back of the 4-entry fill queue so that other fills pass it. The queue takes
no new fill in a cycle in which its head is such a fill and others wait
behind it, so ``fill_ready_o`` does not follow ``cancel_i``. Flush and Write
Zeroes send their one request when the job is taken.

Requests
--------

The request builder reads the job table, then computes the chunk's first
block (``chunk * 8`` for 512-byte blocks, ``chunk`` for 4 KiB blocks) and
adds it to the low half of SLBA, then adds the carry to the high half in the
next stage. Each request is two beats of ``kh_media_req_t``, beat 0 first and
``tlast`` on beat 1.

==============  ================================================================
Field           Value
==============  ================================================================
opcode          the NVMe opcode of the job
tag, ns         the job's tag and namespace
chunk           chunk index for Read and Write, 0 otherwise
slot            Read and Write: the chunk's slot, DSM: the filled slot,
                otherwise 0
lba             Read and Write: SLBA + first block, otherwise SLBA
nblocks         Read and Write: the chunk's blocks (8 or 1, fewer in the last
                chunk), Write Zeroes and DSM: NLB + 1, Flush: 0
flags           FUA and deallocate of the job, ``last_chunk`` on the last
                chunk and on every one-request command, ``pi_check`` set when
                the namespace carries PI (PI type not 0)
ref_tag         PI types 1 and 2 on Read and Write: the job's reference tag
                plus the chunk's first block, otherwise the job's value
app_tag, mask   the job's values
==============  ================================================================

In the lean build the PI fields are 0 and no PI logic is built.

Statuses and events
-------------------

A status is taken as its command's when its tag has a request without a
status, and for a Read only when bits 2:0 of its chunk and bits 6:0 of its
slot name a window entry in the waiting state. The status at the head of the
queue is matched from its third cycle on, after its context's status count,
chunk count and window slot have been read. A write to one of them in
between, or a new context for its tag, starts the reads again, so the
status is matched against the state of the cycle in which it is taken. Any other status is
counted in the STRAY register and dropped.
The first status that is not OK is mapped and reported once as ``EvError``:

=====================  ==========  ==========
Back-end code          SCT         SC
=====================  ==========  ==========
MediaOk                success
MediaWriteFault        2h          80h
MediaUnrecoveredRead   2h          81h
MediaDeallocated       2h          87h
MediaAccessDenied      2h          86h
MediaInternal          0h          06h
any other code         0h          06h
=====================  ==========  ==========

``EvMediaDone`` is sent once per job when every chunk has its status (one
request for Flush, Write Zeroes and DSM). An error event of a command always
goes out before its done event. A Read without an error or a cancel sends
``EvChunk0Ready`` before ``EvMediaDone``. After an error or a cancel,
``EvChunk0Ready`` may still follow the error, or not come at all, so
kh_cmdctx must ignore it for a cancelled tag.

A done event also waits until every slot operation that the command's
statuses produced (a ``SlotSetReady`` of a Read chunk or a ``SlotFree`` of a
Write chunk) has been taken on ``slot_req``, whether that operation is queued,
offered or being formed in the same cycle. Done events of every command are
held while any slot operation other than an allocation is queued or offered,
because kh_buf reports a refused operation with an error event that must
reach kh_cmdctx first. A status is
counted one cycle after its operation is formed and the done flag is
registered once more, so the operation is always open before the done event
can be loaded. An assertion in kh_media checks this.

Cancel drain
------------

While ``cancel_i`` of a tag is set kh_media allocates nothing more for it and
sends no new request for it. A request that waits in the builder or in front
of a held request stream is dropped before its first beat, and its slot is
freed; once a first beat has been offered the request is sent, because a
stream beat cannot be withdrawn. A fill for a cancelled tag is freed at once.
The READY slots of a cancelled Read are freed one at a time, each held in a
register while its slot is read, and each MEDIA slot is freed when its status
returns. The done event follows when every request that was
sent has its status.

The cancel bits of the contexts are read by a scan that runs on the unit's
gated clock. A Write that is waiting for its fills gives kh_media no work, so
a cancel of that Write alone would never be seen. A Write whose data pointer
is refused before its first chunk is handed over is that case, and without a
wake it would never complete. kh_cmdctx therefore raises ``media_cancel_o`` while a cancelled
command waits for its media phase, and the top level wakes kh_media with it.
kh_nvme asserts that every context with a cancelled tag sets its cancel flag
within 16 cycles.

A fill can still arrive after the done event of a cancelled Write or DSM,
because chunk ends of the command can be in kh_pi or kh_buf when kh_media
reports done. Such a fill is freed like any fill of a cancelled tag, because
kh_cmdctx keeps the tag out of its free pool, with its cancel bit set, until
every chunk end and fill that was on the path at its return has left.
``fill_out_o`` pulses for each fill that leaves the fill queue, issued or
freed, and not for a fill that goes round to its back, and kh_cmdctx counts
these for that fence (see Tag return after a cancelled Write in kh_cmdctx).
``fill_idle_o`` reports the empty fill queue and is used by the unit
testbench only. An assertion counts the fills of each
context and checks that a context never takes a fill for a chunk beyond its
command or more fills than its command has chunks.

During a drain (``pm_ctl_i.drain``) no job is taken, no allocation is made
and no new request is offered. A job that kh_cmdctx offers then is dropped by
the clear. A request whose first beat was offered before the drain is still
sent, and the drain waits for it and for its status. Every other request is
handled as if its command were cancelled. A built request is dropped before
its first beat and its slot freed, and a fill is freed when it reaches the
head of the fill queue, whether its job was taken or not. The fill queue
therefore keeps emptying, and kh_buf port 0 can pass on the Write data that
is still arriving from the host. The issue queue empties once the offered
request, if there is one, has gone, because the requests built behind it
wait for it. A command that is not cancelled and
lost a request this way sends no ``EvMediaDone``, and is left to the clear. A
cancelled command still sends its done event once its sent requests have
their status. A fill freed in a drain is not counted in STRAY unless its tag
is cancelled.

Reads are handled in a drain as follows. Every walker stops at the start of
the drain and takes no chunk after its drop phase, so no chunk is loaded into
the delivery register in a drain. A chunk loaded in the cycle before the drain
is still taken, because a stopping walker accepts its own chunks until its
drop phase ends. The READY slots of every Read are freed in a drain, as for a
cancelled command, and so is each slot that becomes READY when its status
returns during the drain. The delivery register loads nothing then, so the
scrub never meets a slot that is being handed to a walker. Freeing them also
answers an allocation of a command with a walker that waits in kh_buf at the
read cap. At the layout size the walker commands alone can fill the read
class. At the default size kh_media holds at most 52 read slots, so the cap
is reached only with delivered chunks that port 1 has not yet freed, and the
slots that kh_media frees answer the allocation all the same.
The answer is dropped like any request built in a drain, and the slot goes
back at once. Statuses, slot operations and events go on, and ``busy_o``
counts all of them, the delivery register and the scrub.

Firmware window
---------------

======  ============  ======  =====  ==========================================
Offset  Name          Access  Reset  Fields
======  ============  ======  =====  ==========================================
0x000   CTX_USE       RO      0      [7:0] read contexts, [15:8] other contexts
0x004   REQ_COUNT     RO      0      requests sent
0x008   STS_COUNT     RO      0      statuses taken
0x00C   ERR_COUNT     RO      0      statuses that were not OK
0x010   STRAY         RO      0      [15:0] unmatched statuses, [31:16] fills
                                     freed for a tag without a context
0x014   FLAGS         RW1C    0      [0] stray status or fill, [1] media error
0x018   IRQ_ENABLE    RW      0      [1:0] raise ``irq_o`` for the FLAGS bit
0x01C   OUTSTANDING   RO      0      requests sent without a status
0x020   READ_SLOTS    RO      0      read slots held by kh_media
======  ============  ======  =====  ==========================================

The counters are 32 bits (STRAY 16 bits each) and wrap. A write to a
read-only offset, or any access to another offset, answers with an error.

Reset and clear
---------------

``rst_ni`` and ``clr_i`` close every context, empty every queue and set the
counters to 0. kh_pm pulses ``clr_i`` only after the drain, when every sent
request has its status, so no status of an old request arrives afterwards.

Limits
------

* A fill that arrives for a cancelled Write after the command's done event
  is freed only because the tag is still cancelled. The fence in kh_cmdctx
  guarantees this, so kh_media itself does not tell the uses of a tag apart.
* The fill queue passes a fill whose job has not arrived, but if four such
  fills fill the queue outside a drain, the fills behind them wait.
* The cancel bit of a context is sampled four contexts per cycle, so a
  context sees a new cancel within 8 cycles. The request stream checks
  ``cancel_i`` directly before offering a request.
* At the layout size the free-slot condition of the chunk 0 rule fails while
  kh_media holds 6 or more write slots, even with no read slot in use. A
  sustained Write stream can therefore hold back every new Read without a
  bound. The case is listed in doc/known_issues.rst.

Tests
-----

The unit testbench ``dv/unit/media/tb_kh_media.sv`` (``media``,
``media_seed3`` and ``media_rate`` in the test table) runs kh_media against a
stand-in for kh_buf that keeps every slot's state and owner and applies the
class caps and the walker reserve, and a back-end model that returns
statuses in any order with random latency and random error codes. A reference
model of every command computes the expected request fields and checks the
events.

=============================  =============================================
Part                           What it checks
=============================  =============================================
basic                          Read, Write, Flush, Write Zeroes and DSM;
                               every request field, done events, counters
lookahead and order            three long reads with status latency up to
                               900 cycles: chunks delivered in order to the
                               bound walker, never more than 8 ahead
walker priority                a bound command gets the allocations ahead of
                               an unbound one
errors                         every back-end code and an unknown one, the
                               first error of each command reported once and
                               before its done event
cancel drain                   a cancelled Write with 6 fills behind a held
                               request stream: at most the offered request
                               goes out, every slot comes back; a cancelled
                               Read frees its READY slots; a Read cancelled
                               before its job sends nothing
random                         mixed commands with backpressure on every
                               output, errors and cancels; no slot freed
                               twice, none left over
drain                          no request offered during a drain, busy low
                               once every sent request has its status, then
                               clear and new traffic
drain with fills held          request stream held until the issue and fill
                               queues are full and a Write's fills wait, then
                               a drain with a Write cancelled in the issue
                               queue and fills of a Write whose job never
                               came: every fill taken, at most the offered
                               request sent, every write and MEDIA read slot
                               freed, the cancelled Write's done event, STRAY
                               unchanged, busy low, then clear and traffic
drain with a request offered   a Write's first request offered and held by
                               the back end across the drain: busy high
                               until it is sent and has its status, then
                               clear and traffic
drain with the walkers         three bound 160-chunk Reads with chunk
stopped                        statuses due; the walker model stops taking
                               chunks 8 cycles into the drain: busy low, no
                               chunk offered and no MEDIA or READY read slot
                               left, then clear and traffic
drain at the read cap          20 Reads without a walker holding chunk 0 and
                               4 walker Reads, with 45 delivered chunks kept
                               from port 1, so that the read class is at its
                               cap of 96 with 51 slots held by kh_media (52 is
                               the most it can hold) and a walker allocation
                               waiting: the allocation answered, busy low, no
                               read slot left, then clear and traffic
chunk 0 held back              port 1 held until a walker Read has 84 chunks
                               out: a new Read without a walker allocates
                               nothing while the walker Read still gets its
                               allocations, then allocates once port 1 goes on
no free slot                   write class at its cap and four walker Reads
                               with full windows fill the buffer: a new Read
                               without a walker allocates nothing until write
                               statuses free slots
fill pass                      a Write's fill behind the fill of a Write whose
                               job has not arrived: the later fill is issued
                               first, and the waiting one once its job comes
reset and clear                reset and clear in mid-traffic, a window read
                               in the first cycle after reset, traffic again
                               afterwards, busy low at the end
rate (``media_rate``)          back-end latency 480 to 1,920 cycles and a
                               host side that takes one chunk per 128
                               cycles: 128 KiB reads at QD 32 and 4 KiB reads
                               at QD 128 keep the host side busy at least
                               90% and 85% of 20,000 cycles
=============================  =============================================

In every part the stand-in buffer fails the test if an allocation without a
walker would have to wait for the open limit or for a free slot, and an
allocation without a walker past chunk 0 fails it as well.

The rate part models only kh_media and an ideal host side, so it shows that
the chunker and the slot pool do not limit the targets. The targets
themselves are measured at the top level. The sequential Reads of
``top_perf_seq`` (``make test``) give these shares of the open host W
cycles:

====  ===========  ===========  =====================================
Seed  Default      Lean         Waiting for a ready chunk, both builds
====  ===========  ===========  =====================================
1     98.9%        98.9%        0.27%
2     99.3%        99.3%        0.00%
3     99.2%        99.2%        0.00%
====  ===========  ===========  =====================================

Without the chunk 0 rule the Reads gave 86.3%, 87.7% and 89.2% in both
builds, and waited for a ready chunk in 12.88%, 11.31% and 9.79% of the open
cycles. A cycle watchdog stops every run.
