Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who had only the requirements and
the plan. They worked concrete cases through it (operations meeting on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. A second review of the plan added the cases R2-1 to R2-5. The
cases L-1 and L-2 were found later by reasoning, and their fix changed the kh_dmard drain. Three later changes were
reviewed from their design notes in the same way, by a reviewer who had only the requirements, the plan and the
note: the kh_dmard drain (DR2-1 to DR2-7), the fence that holds the tag of a cancelled Write (TR-1 to TR-5), and the
timing changes of kh_buf and kh_regs (TM-1 to TM-5). The case T-1 was found by a top-level test, and its fix added a
wake source to the clock gating rule. Three more changes were reviewed from their notes and their RTL: the bound on
firmware beat access and the owner check of slot frees in kh_buf (no fault found, and the bound recomputed at 24
cycles for writes and 28 for reads against the stated 32), the order of error events ahead of the last done event
(ER-1), and a store that parked media and walk jobs by tag in kh_cmdctx (PJ-1 and PJ-2). That store was not taken,
because it served parked commands in tag order and so lost the urgent class of ``top_arb_wrr``, but PJ-1 also held
for the design without it. Its successor, which parks the jobs in order queues, was reviewed from its note and RTL
(PO-1 to PO-7), and the case PO-8 was found by ``top_arb_wrr`` on its first RTL. The case DR3-1 was found by
top-level tests and worked through from its note and the RTL, and its fix, which changed what kh_media does in a
drain, was then read by an independent reviewer, who found the Read-side cases DR3-2 to DR3-4. The BAR0 intake
skids of kh_regs were read in their RTL by an independent reviewer, who found the doorbell wait RV-1, the lost
MSI-X table write RV-3 and the specification slip RV-2. A later reading of the same RTL found RV-4 and RV-5, writes
accepted before a clear that act after it. The case IM-1 was found by a reset storm at the top level, and its fix,
which gates MSI-X offers by the masks, was then read in its RTL by an independent reviewer, who recorded MX-1 to
MX-3 as failing tests of kh_irq and of the top level. Their fixes made a message carry the table entry as it is
when its offer starts and added a wake source to the clock gating rule. The move of the tables into RAMs was reviewed
twice: the plan's storage rules by a reviewer with the requirements and the plan (SA-1 to SA-7), and the detailed
storage design of each changed unit from its design note by one reviewer with the requirements, the plan and the
notes (the storage sections, with the cases that the unit tests found on the first RTL). The sequential payload
changes were reviewed from their note in the same way (SQ-1 to SQ-4), and so was the bounded fence that replaced
the idle steps of TR-1 to TR-5 (FE-1 to FE-3). The case LR-1, a completion written before the last beat of a list
read, was found by reasoning, and its fix was read in its RTL by an independent reviewer together with the
hand-off of entries on one channel per kind and the ready wake of kh_sqarb (EC-1 to EC-5). Each row gives the
failing case, its severity, the fix, which is in the design unless its section says otherwise, and the test or run
that covers it. A test that fails today is listed in doc/known_issues.rst, and the row then stands on its unit test
alone.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - CQ 5 is full when tag 17 retires. Its completion is staged by tag and the tag goes back to the pool. The next
       entry gets tag 17, fails a check, and overwrites the staging entry and its list link, so one completion is
       lost and another is doubled.
     - high
     - The tag and the per-SQ count return on the B response of the entry's burst.
     - ``cpl`` (tag reuse while a CQ is full), ``top_cq_full_late``
   * - DR-2
     - A 4 KiB Read's walker hands over its only segment, marked last, before any AW is issued. The burst count is
       zero, so the host phase reports done and the completion is written before the data.
     - high
     - A burst is counted when its segment is accepted. The host phase is done when the last-marked segment is
       accepted and the count is zero.
     - ``dmawr`` (late data and late B), ``top_random_prp``
   * - DR-3
     - The write class is at its cap, the drain stops and the walkers take all 64 read tags. The drain enters walker
       A's chunk and frees one tag, which walker B takes. A cannot issue the burst that the drain waits for.
     - high
     - Each walker keeps 2 read tags of its own.
     - ``dmard`` (tag reserve with the drain stalled)
   * - DR-4
     - Firmware fills slot F for Set Features data, but port 0 allocates and fills a new slot and hands it to media,
       which has no job for it. For Identify, port 1 frees F while firmware still owns it.
     - high
     - Firmware slots are FW_OWNED. A transfer names its slot, port 0 neither allocates nor hands off, port 1 does
       not free, and the end is reported to the mailbox.
     - ``buf`` (FW_OWNED slots), ``top_enable`` (Identify through a firmware slot)
   * - DR-5
     - Two bursts of one CQ carry different AWIDs and the second B returns first. The MSI-X goes out while the
       earlier entries may not be visible, and they then wait past the aggregation time.
     - medium
     - All bursts of one CQ carry one AWID.
     - ``cpl`` (one AWID per CQ, B order), ``top_msix_agg``
   * - DR-6
     - The completion arbiter grants CQ 2 for 8 entries, and in the next cycle the registered room vector still shows
       room, so it grants 8 more against a stale tail. The SQ arbiter can fetch the same entries twice the same way.
     - high
     - The grant reserves the CQ tail at once and room is judged against the reserved tail. The fetch grant sets the
       fetch-in-flight bit, which masks the SQ in the next cycle.
     - ``cpl_merge_reserved_tail``, ``sqarb_grant_masks_stale_ready``, ``sqarb_lag``, ``make model`` (the variants that drop the rule find the overwrite)
   * - DR-7
     - An abort finds tag T in the CID table, but T retires and is reused before the cancel bit is set, so an
       unrelated command is aborted.
     - high
     - The cancel stage compares SQID and CID in the context and reports "not aborted" on a mismatch.
     - ``cmdctx_abort`` (reuse race swept over the retire time), ``top_abort``
   * - DR-8
     - A PRP list fetch returns SLVERR in mid-Read. The walker stops without its last segment, so the command never
       retires and its slots and walker are lost. A guard error on a Write leaves its slot in HOST_FILL.
     - high
     - The cancel drain: the walker emits an end mark, port 0 frees the chunk being filled, media frees READY slots
       and allocates no more, and each phase is done when everything issued has its response.
     - ``ptrwalk`` and ``dmard`` (SLVERR, cancel, end marks), ``buf`` (err frees the slot), ``media`` (cancel drain), ``top_prp_list_error``
   * - DR-9
     - Quiesce waits for every tag, but the host keeps an Asynchronous Event Request with firmware, so the
       acknowledge never comes.
     - high
     - Quiesce waits only for work that hardware owns.
     - ``pm`` (quiesce with busy units), ``top_quiesce``
   * - DR-10
     - CC.EN falls while firmware fills slot 7 for Identify on admin tag A. After re-enable slot 7 belongs to a Read
       and firmware's stale staging write lands in it, and the stale transfer completes a new admin command twice.
     - high
     - The drain waits for firmware's acknowledge, and window operations carry the enable epoch, so stale ones are
       refused.
     - ``cmdctx_epoch``, ``buf`` (stale epoch refused)
   * - DR-11
     - Two single-port banks of the reorder RAM each take one write and one drain read per cycle, so collisions cap
       both at about 0.83 beats per cycle.
     - high
     - Four single-port banks selected by beat[1:0], with a write queue per bank.
     - ``dmard`` (R channel busy 99.2% with 480 cycles of latency), ``top_perf_seq``
   * - DR-12
     - 32 write bursts cover 16 KiB against a 15.9 KB bandwidth-delay product, and one AWID per command makes every
       burst wait for the slowest earlier one, so sequential reads fall to about 70%.
     - medium
     - 64 write bursts, each with its own AWID, mapped to the command's tracker.
     - ``dmawr`` (64 bursts outstanding, 99.2% of cycles carry W), ``top_perf_seq``
   * - DR-13
     - The aggregation timer starts at the B response, about 480 cycles after the entry was written, so a timer
       message comes later than the aggregation time.
     - medium
     - Each interrupt event carries the time stamp of its AW, and the timer is armed from the oldest unsignalled
       entry's stamp.
     - ``irq`` (timer from the stamp), ``top_msix_agg``
   * - DR-14
     - PI records written one at a time, or read, modified and written, take bank accesses to 1.054 times the payload
       minimum on 512-byte sectors with PI.
     - medium
     - PI records are gathered per chunk and written as whole 32-byte rows.
     - ``buf`` (bank counters 2.02 accesses per payload beat), ``top_bank_ratio``
   * - DR-15
     - No back-end latency was given, so the read lookahead and the read slot pool could not be checked.
     - low
     - Back-end latency is uniform between 1 and 4 us. A lookahead of 8 chunks on 4 walker commands covers 4,096
       cycles. Since a Read without a walker allocates only its chunk 0 (SQ-1 to SQ-4), kh_media holds at most 52
       read slots, which cover about 13.9 us.
     - ``media_rate`` (kh_media with 1 to 4 us back-end latency)
   * - R2-1
     - All I/O tags are in use and a completed fetch of eight Reads from SQ 5 waits in its fetch slot. SQ 5's earlier
       commands finish, its count reaches zero, and firmware completes Delete SQ 5. The Reads are dispatched later and
       write memory that the host has reused.
     - high
     - The per-SQ count rises by the number of entries at fetch grant, and I/O entries may pass an admin entry that
       waits for a tag.
     - ``sqarb`` (counts raised at grant), ``cmdctx_tags`` (I/O passes admin entries that wait for a tag), ``make model`` (queue_base with Delete SQ)
   * - R2-2
     - A cancelled Write's filled slot waits in MEDIA behind a backpressured request stream, and is never issued or
       freed. A Read cancelled between the two page segments of a chunk leaves a partly read slot. Slots leak until
       writes hang.
     - high
     - On cancel, media frees MEDIA slots whose request was not issued, and port 1 frees a slot delivered to the
       walker, read or not, when the end mark arrives.
     - ``media`` (cancelled Write with fills behind a held request stream), ``buf`` (drop frees a delivered slot)
   * - R2-3
     - SQ 1 has 1,024 entries and CQ 1 has 64. The host is late with CQ 1's head doorbell, and 504 finished commands of
       SQ 1 hold every I/O tag while staged, so all other queues stop.
     - high
     - An I/O fetch is granted only for as many entries as its CQ has free places, less the commands already fetched
       for that CQ and not yet posted.
     - ``sqarb`` (CQ credit at every AR), ``make model`` (queue_two_cq and its variant)
   * - R2-4
     - A walker released only when its end mark has passed the data takes about 624 cycles per 4 KiB Write, so four
       walkers give one command every 156 cycles against the required 128.
     - high
     - kh_dmard keeps eight stream contexts and releases the walker when its end mark is queued.
     - ``dmard`` (eight walkers released with their commands still open)
   * - R2-5
     - A Write with PRP1 = 1004h gives a 512-byte burst that touches 17 bus words, but each reorder tag holds 16
       beats, so the 17th beat overwrites another.
     - high
     - Host read bursts are also cut at 512-byte address boundaries.
     - ``dmard`` (512-byte cuts at offsets such as 1004h), ``dmawr``
   * - TR-1
     - A cancelled Write's tag leaves the fence of kh_cmdctx while a chunk end of its old use is still between
       kh_dmard and kh_media, because an idle input shows an older cycle than the state it stands for, a register on
       the path belongs to no input, or kh_dmard reports host done with its error final beat still queued. The next
       Write on the tag clears the cancel bit and takes the old fill.
     - high
     - The inputs are the same-cycle handshakes of chunk ends into and out of kh_pi, port 0's chunk end pops and
       hand-offs, and the fills that leave kh_media's fill queue (the same-cycle busy outputs before FE-1 to FE-3). kh_nvme has no register between kh_dmard, kh_pi, kh_buf and
       kh_media on this path. kh_dmard counts every chunk end, error final beats included, until it leaves, and
       reports host done only at zero. kh_nvme asserts that no port 0 chunk header and no fill names an I/O tag that
       is free in the pool.
     - ``top_stale_fill``, ``top_host_ooo`` (seeds 1 to 3)
   * - TR-3
     - A tag enters a fence step in the cycle the step fires and is lost, or tags released together overflow a free
       list.
     - medium
     - Each step vector is the old vector less the tags that move, plus the arrivals, and the pool is a bitmap, so
       any number of tags can return in one cycle. kh_cmdctx_tags asserts that no fenced tag is free or offered.
     - ``cmdctx_random``, ``top_stale_fill``, ``cmdctx_tags`` proof (``make formal``)
   * - TR-2
     - The fence waits for kh_pi and kh_buf to be idle as whole units, read side included, so under mixed traffic
       fenced tags can pile up until the pool runs dry and fetch pauses until the units go idle.
     - low
     - The fence counts the chunk ends in kh_pi and port 0 and the fills on their way to kh_media, and a batch of
       fenced tags waits only for the items that were on the path when it started (FE-1 to FE-3).
     - ``cmdctx_fence``, ``top_stale_fill``
   * - TR-4
     - An admin transfer to a firmware slot is cancelled by an R SLVERR, firmware completes the admin tag early, the
       tag is reused, and the old transfer's end report reaches firmware as the new command's.
     - medium
     - None needed: a completion of an admin tag is refused while a transfer of that tag runs (window 1), so firmware
       can complete the tag only after the transfer's end is reported in XFER_EVT.
     - ``cmdctx_mailbox``
   * - TR-5
     - A cancelled command's walker is released while one of its PRP list or SGL segment reads is still
       outstanding, and the late data reaches the walker's next command.
     - medium
     - None needed: a walker returns to idle only when its list reads in flight have all returned (its list
       unit's busy output is part of the release condition).
     - ``ptrwalk``, ``top_prp_list_error``
   * - L-1
     - Four walkers each send a 4 KiB Write chunk of 64 SGL data blocks of 64 bytes. kh_dmard drains a chunk only
       when its last segment is queued, but a stream queues 8 segments and holds at most 50 issued bursts, so no
       chunk is ever complete and nothing drains.
     - high
     - The drain starts a chunk on its first complete burst. kh_ptrwalk keeps each chunk together on the segment
       channel toward the buffer, so only the chunk that holds the channel can be incomplete, and that stream's
       two reserved tags let it issue every burst the drain waits for.
     - ``dmard`` (chunks of many short segments), ``top_sgl_short``
   * - L-2
     - An SGL Read with one data descriptor per segment opens a chunk toward the host with one descriptor in hand
       and waits for a list read per descriptor while it holds the channel, so the end marks and chunks of three PRP
       Reads wait about 1,000 cycles.
     - medium
     - An SGL walker opens a chunk only when the entries it holds cover it or its list fetch has stopped, and end
       marks of walkers that have sent a segment pass a held channel toward the host.
     - ``ptrwalk`` (end marks inside a chunk of another walker), ``top_sgl_walk_latency``
   * - DR2-1
     - A PRP Write with PRP1 at offset 200h and a list opens chunk 0 with PRP1 in hand and waits for the list read
       inside the chunk, so the channel toward the buffer is held for a host read latency and the drain, which has
       started the chunk, idles while other streams hold complete chunks.
     - low
     - The chunk gate applies to PRP walks as well. The drain now prefers chunks whose last burst is issued (see
       the sequential payload changes below), and the one incomplete chunk starts once no other chunk can, which
       the segment channel lock bounds.
     - ``ptrwalk``, ``top_random_prp``
   * - DR2-2
     - A 4104-byte chunk that starts 3000 bytes into a 4 KiB SGL data block is not covered by its first
       descriptor, so a gate that looks at one descriptor waits for a list read that is not needed.
     - low
     - The gate compares the bytes of every entry held (a running count) with the chunk.
     - ``top_sgl_walk_latency`` (1 KiB descriptors, four per chunk)
   * - DR2-3
     - A walker stops inside a chunk and sends its end mark before kh_dmard has seen the command's cancel. The
       drain, locked on that chunk, waits for the cancel, and the end mark has already released the channel lock,
       so a second chunk could be opened.
     - high
     - An end mark that arrives while its stream has an open chunk drops the stream at once. The cancel input is a
       level per tag, which would also have ended the wait.
     - ``dmard`` (walkers stopping inside a chunk without a cancel)
   * - DR2-4
     - The note did not say what kh_dmawr does with an end mark that passes a held channel, nor why a walker that
       has sent nothing may not pass.
     - low
     - kh_dmawr closes the command's tracker and releases the walker when it takes the end mark, and drops it from
       its walker queue later. A walker that has sent nothing would need a new tracker, so it waits. Only the
       channel toward the host keeps the per-walker flag.
     - ``ptrwalk`` (end marks inside a chunk of another walker)
   * - DR2-5
     - An end mark of walker B passes the channel toward the host while it is held by walker A, and finds B's queue
       in kh_dmawr full. The end mark sits in the channel's output register and blocks A's next segment.
     - high if it could happen
     - None needed: the channel is held by A only after B's chunks have all been sent, so B's queue holds only
       segments of complete chunks that kh_dmawr serves before A's chunk, and it drains without A. The end mark
       then enters.
     - ``ptrwalk``, ``top_sgl_walk_latency``
   * - DR2-6
     - A walker is released when its end mark enters kh_dmawr, ahead of its command's queued chunks, so per-walker
       state in kh_dmawr could be taken by the next command.
     - medium
     - None needed: every entry of a walker queue carries its own tag and tracker, and the tracker binding of a
       walker is cleared by the end mark and taken afresh by the next command's first segment. This release point
       is the plan's, not new with the drain change.
     - ``dmawr``, ``top_random_prp``
   * - DR2-7
     - The 17-bit count of bytes held wraps on SGL data blocks of 128 KiB or more, so the walker waits for a list
       read it does not need.
     - low
     - Each entry counts at most 8,191 bytes, and the count has 21 bits, enough for 66 entries (PT-2).
     - ``ptrwalk`` (SGL data blocks up to 6,000 bytes; no test holds 66 blocks of 8 KiB)
   * - TM-1
     - The allocator takes slot 5, its registered candidate, as port 0's held slot. In the next cycle the candidate
       is still slot 5, and a read allocation granted then would take it, so port 0 and the read would own one slot.
     - high
     - None needed: every allocation and the held slot test the candidate against the free map of their own cycle,
       which no longer holds slot 5. Assertions in kh_buf_alloc check both.
     - ``buf`` (assertions on every allocation), ``buf_alloc`` proof (``make formal``)
   * - TM-2
     - A path that allocates a named slot and tests its state for FREE could take the held slot, which stays FREE.
     - low
     - None needed: no allocation names its slot. Read and firmware allocations take the candidate, and moves and
       frees of the held slot are refused because it is FREE. Assertions check both.
     - ``buf``, ``buf_alloc`` proof (``make formal``)
   * - TM-3
     - If stage E of kh_sqarb held a grant for a second cycle, the registered free count would already belong to the
       CQ of the grant behind it in stage D, and a full CQ could pass the credit check.
     - medium
     - None needed: the grant pipeline never holds. An assertion checks that the count in stage E was named for the
       CQ of that stage.
     - ``sqarb``, ``sqarb_lag``
   * - TM-4
     - The registered cancel bit and the registered free count load in every cycle, while datapath flops should have
       an enable.
     - low
     - The cancel bit loads only while the chunk-end FIFO has a head. The free count still loads in every cycle,
       because kh_regs has no valid from kh_sqarb for it (listed in doc/known_issues.rst).
     - none
   * - TM-5
     - A chunk read of slot 9 waits in the new skid of port 1 when tag 70 is cancelled, kh_media frees the READY
       slot, and a new Read takes it. Port 1 would then read and free a slot with a new owner.
     - high if the slot state moved late
     - None needed: kh_media's cancel drain frees only window entries still in the READY state, and an entry
       leaves that state when its chunk is delivered to the walker, before any chunk read of it can be issued.
     - ``buf``, ``media``

   * - T-1
     - A 4 KiB Write whose entry holds an SGL descriptor of type 5 opens a context in kh_media, which then has no
       work and stops its clock. The walker reports SGL Descriptor Type Invalid and kh_cmdctx sets the cancel bit,
       but kh_media reads cancel bits only with a scan on its gated clock, so it never sees it and the Write never
       completes. The next command wakes kh_media with the stale cancel in hand.
     - high
     - kh_cmdctx raises ``media_cancel_o`` while a cancelled command waits for its media phase, and the top level
       wakes kh_media with it. kh_nvme asserts that every kh_media context sees its cancel within 16 cycles.
     - ``cmdctx`` (abort of a held command), ``top_cover_sgl``, ``top_cover_sgl_reserved``
   * - PJ-1
     - The back end holds its request channel until kh_media's issue queue is full, a Flush or Write Zeroes job
       waits at kh_cmdctx's media job output for room in that queue, and CC.EN falls. In a drain kh_media offers no
       new request, so the queue never empties, the job stays offered, kh_cmdctx stays busy and the drain never
       ends.
     - hang
     - kh_media takes no job in a drain, and kh_cmdctx leaves a queued media job to the clear. The hang that
       remained with Writes queued behind kh_media's request path is DR3-1.
     - ``top_disable_parked_flush_reads``, ``top_flr_parked_flush_reads``
   * - DR3-1
     - The back end holds its request ready low until kh_media's issue queue is full of slot answers and Write
       fills, and CC.EN falls (or an FLR arrives). In the drain kh_media offers no request that was not offered
       before, so the issue queue and then the 4-entry fill queue stay full, kh_buf port 0 keeps its next fill
       offered, and the Write data behind it holds kh_pi and kh_dmard busy. The drain never ends. Fills of a Write
       whose media job was never taken rotate in the fill queue and block it the same way, and a request whose
       first beat was offered was not counted as work, so a clear could withdraw it.
     - hang
     - In a drain kh_media drops every built request that has not offered its first beat and frees its slot, as
       for a cancelled command, and frees every fill at the head of its fill queue. Its busy now counts the fill
       and issue queues and the offered request in a drain. A command that lost a request this way sends no done
       event and is left to the clear.
     - ``media`` (drain with fills held, drain with a request offered), ``top_disable_parked_flush``,
       ``top_flr_parked_flush`` and their ``_reads`` forms, both builds
   * - DR3-2
     - A Read holds a walker and the chunk it waits for is at the back end when the drain starts. The walker stops,
       passes its drop phase and takes no more chunks. The chunk's status returns later, the slot becomes READY,
       and kh_media loads it into its delivery register, which took a cancel into account but not the drain. The
       chunk stays offered to a walker that never takes it, ``busy_o`` stays high, and CSTS.RDY never falls (or
       ``flr_done_o`` never rises).
     - hang
     - kh_media loads no chunk for delivery in a drain. A chunk loaded in the cycle before the drain is taken by
       the stopping walker, which accepts its own chunks until its drop phase ends.
     - ``media`` (drain with the walkers stopped), ``top_disable_reads_inflight``, ``top_flr_reads_inflight``,
       both builds
   * - DR3-3
     - kh_media holds 96 read slots, past its open limit of 88 because commands with a walker may allocate up to
       the read cap, and an allocation of a command with a walker waits in kh_buf at the cap when the drain starts.
       In the drain only cancelled commands had their READY slots freed, so with DR3-2 fixed no read slot comes
       back, the allocation is never answered and both kh_media and kh_buf stay busy.
     - hang
     - In a drain kh_media frees the READY slots of every Read, including those whose status returns during the
       drain, the way it does for a cancelled command. Because delivery loads nothing in a drain, the scrub never
       meets a slot that is being handed to a walker. The waiting allocation is then answered and its request
       dropped. Since a Read without a walker allocates only its chunk 0, kh_media holds at most 52 read slots at
       the default size, and the cap is reached there only with chunks delivered to walkers that port 1 has not
       yet freed. The case as written is therefore reachable only at the layout size (SQ-3), and the fix stays.
     - ``media`` (drain at the read cap, re-derived: 51 slots held by kh_media and 45 delivered chunks kept from
       port 1), ``top_disable_reads_cap`` and ``top_flr_reads_cap`` (re-derived: drain with kh_media at its 52
       read slots), both builds
   * - DR3-4
     - In a drain a Read's last status returns with an error. kh_cmdctx takes the error event, sets the cancel bit
       and goes idle, and kh_media has nothing outstanding, so kh_pm sees two idle cycles and raises the reset
       event. kh_media's cancel scan sees the bit up to 16 cycles later and then frees slots and offers a done
       event, after the idle check. A fast acknowledge would clear the block with that event offered.
     - low
     - kh_pm waits for 20 consecutive idle cycles in Wait (``DrainQuiet``) before the reset event, which covers
       the 16-cycle cancel bound that kh_nvme asserts for kh_media. No top-level test provokes the case.
     - ``pm`` (cycle model of the quiet count), both builds
   * - PJ-2
     - In the parking store, a Flush at the output blocks parked jobs of the other kind, a parked cancelled command
       keeps kh_media's clock on, and the room signal crosses into a 512-way arbiter in one cycle.
     - low
     - That store was not taken. Its successor takes a Flush or Write Zeroes into a register of kh_media (PO-1),
       wakes kh_media only for cancelled commands whose media job it holds, and sends the room bits from flops.
     - ``media``, ``top_disable_full``
   * - PO-1
     - The room bit for Flush and Write Zeroes was read from kh_media's issue queue a cycle early and was no
       reservation. An answer and a fill can fill the queue between the pick and the offer, so the Flush holds the
       offer register against Reads while the back end holds its request channel, and a stricter threshold than
       the take itself can hold the other kind off while Reads keep the queue full.
     - medium
     - kh_media takes a single-request job into a one-entry register whenever its kind has a context, and the room
       bit is loaded from that register's next state. The take within two cycles is asserted for every job kind.
     - ``media``, ``top_arb_wrr``, ``top_disable_full``
   * - PO-2
     - With 480 Reads parked and the back end at 120 us, an urgent Read waits behind every older parked Read of
       normal SQs, about 2.4 ms by estimate.
     - medium
     - One order queue per kind and SQ class, with urgent first and the weights of kh_sqarb in the pick.
     - ``top_arb_wrr``, ``cmdctx_dispatch``, ``cmdctx_random``
   * - PO-3
     - A Write walk entry left by a cancelled command on a tag that is reused serves the next Write of the tag
       ahead of jobs that became ready before it, against the order stated for walk jobs.
     - low
     - None in the RTL. The exception is stated in doc/interface.rst and listed in doc/known_issues.rst.
     - none
   * - PO-4
     - doc/interface.rst said that Reads and other commands never wait for each other's contexts, but the two kinds
       share the 32 contexts, and a Flush at the offer held Reads back.
     - low
     - The text now states the shared total, and PO-1 removes the hold.
     - none needed
   * - PO-5
     - The note's "at most one entry per tag" was not asserted, the room bits were asserted one way only, and no
       assertion covered the class pick.
     - low
     - Shadow of parked tags in kh_cmdctx_mjob, room bits equal to the count compares, urgent first and credit use
       in the class pick, one pop per cycle. A bounded progress property was not added, because a kind's room can
       be taken by the other kind through the shared total.
     - ``cmdctx_*``, ``media``, top-level tests with assertions on
   * - PO-6
     - Holding a chunk 0 event while a Write mark pushes put two 512-way selects in front of the event ready.
     - low
     - Reads no longer go through the walk queue, so chunk 0 events never wait and the event ready is as before.
     - ``cmdctx_retire``, ``cmdctx_random``
   * - PO-7
     - A cancelled command that waits for a media context completes only when it is first in its queue.
     - low
     - None. Stated in doc/interface.rst and listed in doc/known_issues.rst.
     - ``cmdctx_abort``
   * - PO-8
     - ``top_arb_wrr`` keeps 320 Flushes outstanding, fewer than the tags, so with parking every entry is fetched at
       once and fetch order no longer decides service. In fetch order per kind the grants followed the number of SQs
       per class (shares 44.1%, 33.4%, 22.5%) and an urgent SQ waited up to 4,282 cycles.
     - high
     - The class pick of PO-2 applies kh_sqarb's order where the commands wait.
     - ``top_arb_wrr``
   * - ER-1
     - A failed chunk now holds kh_buf port 1 and the read side of kh_pi until kh_cmdctx takes its error event. That
       intake waits only on firmware's XFER_EVT queue, so read data of every command stops while firmware leaves
       that queue full after an admin transfer.
     - low
     - None needed for correctness. The wait is stated in the unit documents of kh_buf and kh_pi.
     - ``ptrwalk``, ``pi``, ``buf``
   * - RV-1
     - After a BAR0 write, a read whose AR comes in the same cycle as a doorbell's AW is served first while the
       doorbell's W beat waits in the intake skid, so kh_sqarb's request rises 7 cycles after the W handshake
       (10 beside a single-beat MSI-X table read), against 4.
     - medium
     - W ready is a flop that is high only for the beats of the burst that the engine serves, with room for its B,
       so the W handshake again marks the take. Reads and writes that wait together are served in turn.
     - ``top_doorbell_read_beside``, ``top_idle_power``, ``regs``
   * - RV-3
     - kh_regs sends the B of an MSI-X table write when kh_irq takes it, and every clear returned kh_irq's table
       port to idle, so a write taken 1 to 3 cycles before the clear of a CC.EN drain was lost after its B, and a
       table read waiting at that clear returned zero.
     - high
     - Only an FLR clear, which empties the table, resets kh_irq's table port and answer and kh_regs' count of
       outstanding answers. A controller reset clear lets a taken request finish, and a waiting read returns the
       table's data.
     - ``top_msix_write_at_clear``, ``irq``, ``regs``
   * - RV-4
     - An MSI-X table write whose W handshake comes 1 or 2 cycles before the clear of an FLR drain waits in the BAR0
       intake, for kh_irq to wake and then for the clear, and kh_irq takes it after the clear. The write lands in the
       emptied table (2 of 15 offsets in ``top_msix_write_at_flr``), so a vector control write can leave a mask bit
       clear after the FLR, although a table write accepted before the FLR is lost with the table.
     - high
     - kh_regs_bar counts the W beats between the port and the engine. An FLR clear marks every one of them, a beat
       accepted in the clear cycle included, and the engine takes each marked beat without effect and without
       waiting for kh_irq, so its burst still ends with an OKAY B. kh_irq already dropped a request that it had
       taken before the FLR clear.
     - ``top_msix_write_at_flr``, ``top_msix_table_flr``, ``regs_wr_before_flr``, ``regs``
   * - RV-5
     - A CC write whose W handshake comes in the cycle before an FLR clear is taken by the engine after the clear,
       so CC reads 00460000h after the FLR, where every BAR0 register must read its reset value. A doorbell accepted
       in the cycle before the clear of a CC.EN drain is also taken after it and refused, while the specification
       let only a beat accepted in the clear cycle act after the clear.
     - medium
     - The discard of RV-4 covers every beat held at an FLR clear. At a controller reset clear, whose timing the
       host does not control, the design was kept, and the specification now says that a beat accepted and not yet
       applied at that clear acts after it, so a doorbell among them is refused.
     - ``regs_wr_before_flr``, ``regs_db_before_clear``, ``regs``, ``top_flr``
   * - RV-2
     - The exception to the walk order in the specification named a Write whose tag is given again while its
       cancelled walk job still waits in the order queue. A Dataset Management command's walk job waits in the
       same queue and meets the same case, and the text did not say so.
     - low
     - The exception names both commands. The design was not changed.
     - None (specification text). The case is listed as a weakness of the order queues in doc/known_issues.rst.
   * - IM-1
     - An MSI-X offer could start in the cycle in which ``msix_func_mask_i`` rose, or in the cycle of the B of a
       write that set the vector's mask bit, because the offer was decided a cycle before and the vector control
       bit was written after the request was taken. ``top_reset_reads_seed2`` saw a message offered in the cycle
       in which the function mask rose, and earlier runs of ``top_abort_storm`` showed the same.
     - medium
     - A new offer starts only while the function mask is low, MSI-X is enabled and the vector's mask bit is
       clear, and the mask bit is written when kh_irq takes the request, before its B. A queued message whose
       vector is masked before its offer starts returns to its pending bit. An offer that has started stays until
       it is taken, as the port rules require.
     - ``top_reset_reads_seed2``, ``top_abort_storm``, ``irq``
   * - MX-1
     - Vector 11 is masked with its pending bit set. One 64-bit write to its vector control clears the mask bit and
       carries new message data. The mask bit falls at the take, and the message engine, which has the RAM port first,
       reads the entry before the merged write reaches the RAM, so the message leaves with the old data.
     - high
     - A vector is not picked while a write of its address or data waits for the RAM. A message read before such a
       write is marked stale from the take and goes back to its pending bit unless its offer has started.
     - ``irq_unmask_new_data``, ``irq``
   * - MX-2
     - The message of vector 13 waits in the queue behind an offer of vector 12 that the port does not take. Vector
       13 is masked, given new data and unmasked meanwhile. It never reaches the head while masked, so it is sent
       with the data read at its load.
     - high
     - Each queue entry keeps a stale mark, which a write of its vector's address or data sets. A stale head is not
       offered, goes back to its pending bit and is read again.
     - ``irq_queued_new_data``, ``irq``
   * - MX-3
     - Vector 1 is pending under the function mask, or with MSI-X disabled, and the clock of kh_irq has stopped,
       because pending bits do not keep it busy. Lifting the mask or setting the enable does not wake the unit, so
       the message leaves only at the next event, timer step or access, and the host can wait for it without bound.
     - high
     - kh_irq raises ``pending_open_o`` while a pending bit is set for a vector whose own mask bit is clear, and
       kh_nvme wakes the unit while that level meets an open function. Pending bits under a mask still keep no clock
       on.
     - ``top_msix_unmask_gated``, ``top_msix_unmask_gated_lean``, ``irq``

Storage of kh_dmard
-------------------

The move of the kh_dmard per-burst state, segment queues and header queues into register files was reviewed from
its design note by a reviewer who had only the requirements, the plan and the note, and who found RO-1 to RO-3. The
RTL had been written against the note before the review came back, and each finding was checked against it. RO-4
and RO-5 were found by the unit test on that RTL, and RO-6 by reading the issue logic at the layout size.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RO-1
     - Stream 3 is dropped while its head burst T has 3 of 8 beats in. If the throw-away of a dropped stream's head
       needs only the list refill to be in place, T is freed and issued again to stream 5, whose cleared beat
       count then takes the old beats as its own, and the old RLAST marks the new burst complete before its data
       has come.
     - high
     - None needed: the throw-away of a dropped stream's head waits for ``done`` of the head, like the drain step.
       An assertion checks that every pop takes a finished burst.
     - ``dmard`` (cancels inside a burst, 81 of them with seed 1, and the assertion)
   * - RO-2
     - The chunk header is valid at the header file's output only in the cycle after its read. A realigner stage
       that held would lose it and send scrambled slot and chunk fields.
     - medium if a stage could hold
     - None needed: no realigner stage holds, because an operation enters only with space reserved in the output
       queue. The header is held from stage 1 in the stage-2 data register.
     - ``dmard`` (every header checked), ``top_sgl``, ``top_pi``
   * - RO-3
     - A reserve cut to 8 tags / 8 streams = 1 at the layout size leaves one burst in flight per stream.
     - low
     - Not taken (see RO-6): with one tag per stream the unit test's latency-bound phases at the layout size ran
       past their limit.
     - ``dmard_small``
   * - RO-4
     - The issue arbiter is held off for one cycle while the held stream's head segment is refilled from the file,
       but the issue strobe came from the unmasked request vector, so another stream's request issued the held
       stream's stale head a second time (AR 0x10000004 twice).
     - high
     - The issue strobe is the OR of the masked request vector.
     - ``dmard`` (directed burst cuts)
   * - RO-5
     - The unit testbench never pulsed ``clr_i``. A clear in the cycle after an R beat, with the beat in the intake
       stage, the bank queues and the done queue, was not tested, and the handshake-hold assertions fired on the
       drop of every valid that a clear causes by design.
     - medium
     - The testbench pulses a clear 8 times, 0 to 3 cycles after a burst's last beat, and offers a new command in
       the first cycle after it. The hold assertions are disabled during a clear.
     - ``dmard`` (clear in mid-update), ``dmard_small``
   * - RO-6
     - At the layout size 8 tags are fewer than the 16 that a reserve of 2 for each of the 8 streams needs. The
       shared-pool limit wrapped as an unsigned number, so no reserve was kept, and the DR-3 deadlock is possible
       there: with the drain stalled the walkers can take all 8 tags, and the stream the drain then waits on has
       none to issue its next burst.
     - medium (layout size only)
     - None yet. The limit is now stated instead of wrapping (no shared limit where the reserves do not fit), and
       the case is listed in doc/known_issues.rst. A reserve for every stream leaves one tag per stream, which is
       too slow for the layout-size tests.
     - none (``dmard_small`` reports its reserve check as not run)

Storage of kh_cpl
-----------------

The move of the kh_cpl tables into register files was reviewed from its design note by a reviewer who had only the
requirements, the plan and the note, and who worked the cases CP-1 to CP-5 by hand. The row SA-1 is the case of the
storage review of the plan that kh_cpl owns.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SA-1
     - CQ 1 (16 entries, head 8, reserved tail 15) holds five staged completions. It is granted in c0, and its tail
       write lands only at the end of c3, so grants in c1 to c3 reserve slot 15 again.
     - high
     - A granted CQ is masked from the grant until two cycles after its list walk ends, which is at least four
       cycles after its tail write. kh_cpl holds the phase of each CQ in its own register file, written at the
       reservation. The pointer file must show a tail write in ``cq_room_i`` within four cycles, and kh_regs does in
       one. A pointer file that is four or more cycles slower than kh_regs fails the assertions on the reserved tail
       and the burst limit, so the margin is real and finite.
     - ``cpl_room_by_one``, ``cpl_room_by_one_lag3``, ``cpl_ptr_lag3``
   * - CP-1
     - The pointer-file read ports become registered register-file reads, with the data in the cycle after the queue
       ID. If kh_cpl still presents the ID in G1, a grant of CQ 5 registers the head and tail of the CQ granted a
       cycle before and reserves from the wrong tail. The same holds for SQHD in I1.
     - high
     - The queue ID moves to the grant cycle, and the SQ ID of ``sqhd_qid_o`` to the intake cycle, together with the
       register files of kh_regs. The contract is in doc/units/kh_cpl.rst: data in the cycle after the ID, and a tail
       write in T shown by T+4.
     - ``cpl_room_by_one_lag3``, ``cpl_ptr_lag3``; the pointer-file change of kh_regs is not in this design
   * - CP-2
     - A B cleared only the oldest flag of its burst, which stayed the youngest of its AWID. The next burst of the CQ
       was linked behind it, and its own B found no oldest burst, so its tags and SQ counts were never returned.
     - high
     - A B takes its burst out of the AWID order (live, oldest and youngest flags cleared), and an append searches
       only live bursts. Assertions check one match per B, at most one tail per append and one oldest burst per
       AWID.
     - ``cpl_return_overlap``, ``cpl``
   * - CP-3
     - An intake of CQ c fires while c's grant is in G3. If the grant decided at G3 that no entries remain, the walk
       end would not move the list head, and the next grant would post an entry already posted.
     - medium
     - Whether entries remain is decided at G4 from the pending count, which includes the intake of G3, and the
       intake still waits while G4 holds its CQ. An assertion checks that a walk end moves the head exactly when
       entries remain.
     - ``cpl_intake_in_grant``
   * - CP-4
     - kh_sqarb's CQ credit assumes that a posting reaches it no earlier than the tail write of the same burst.
     - low
     - The posting is queued at G4 and leaves the queue's output register at G4+1 at the earliest, the cycle of the
       tail write. An assertion checks the tail write after each issue.
     - assertion in ``cpl`` and the top-level tests
   * - CP-5
     - A CQ deleted with staged entries and created again would find its list non-empty and link new entries behind
       tags that have been reused.
     - low
     - No change. A CQ is deleted only after its SQs, and an SQ delete completes only when its staged completions
       have been returned, so a CQ is created with no staged entries. An assertion at create checks it.
     - assertion in ``cpl`` and ``top_delete_cq_bound``

Storage of the pointer file
---------------------------

The move of the kh_regs pointer file into register files, with the fetch-in-flight rule of kh_sqarb that depends on
it, was reviewed from its design note by a reviewer who had only the requirements, the plan and the note, and who
worked the cases by hand (RG-1 to RG-6). The rows SA-2, SA-3 and SA-5 are the plan's own cases for this change. The
doorbell and the unit writes each have a two-stage lane with one register file copy of each field per reader, so
the table gives the timings in cycles of those lanes.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SA-2
     - SQ 2 has head 0 and tail 8. The last beat of its fetch clears fetch-in-flight, the stale non-empty flag
       grants SQ 2 again two cycles later, and the copy read in stage B still has head 0, so entries 0 to 7 are
       fetched twice.
     - high
     - kh_regs shows a head write in the flag and in every copy two cycles after it. kh_sqarb keeps
       fetch-in-flight set until three cycles after its head write, one cycle of margin, and asserts that every
       fetch starts at the last head written.
     - refill case in ``sqarb``, ``sqarb_lag`` and ``sqarb_grant_masks_stale_ready`` (one SQ refilled by exactly one
       fetch after each of 12 head writes, every fetch range checked)
   * - SA-3
     - The register files come up with head 23 and tail 9 for the admin SQ, so its first doorbell is refused. A
       doorbell taken in the cycle before a CC.EN clear lands after it and leaves a stale tail.
     - high
     - A written bit per field and queue, zeroed by ``rst_ni``, the clear and a create, makes an unwritten entry
       read as zero. The clear zeroes both lane stages and their forward registers, and an assertion checks that
       no lane is valid after a clear.
     - ``regs_first_doorbell`` (random register file contents, admin SQ rung as soon as it is created),
       ``regs_db_before_clear`` and the end of ``regs`` (doorbell taken in the cycle before the clear, PTR_SQ zero
       after it)
   * - SA-5
     - A doorbell meets kh_sqarb's head write at one pointer pipeline read port and waits a cycle, so the request
       rises in cycle 5.
     - medium
     - The doorbell and the head write have lanes of their own and never wait. On one SQ in the same stage the two
       flag writes are merged, each with the other's new pointer. The wake is raised at decode and the tail is
       checked at the register file output, so the flag is high 3 cycles and the request 4 cycles after the W
       handshake.
     - doorbell collision phase of ``regs`` and ``regs_seed3`` (same SQ and another SQ, in stage 0 and stage 1,
       and a CQ head doorbell with a tail write), ``top_bar_doorbell_busy``, ``top_doorbell_read_beside``,
       ``top_idle_power``
   * - RG-1
     - kh_cpl keeps presenting ``cq_rd_qid`` in G1 while the register file needs it a cycle earlier. CQ 2 granted in
       c0 and CQ 5 in c1, so CQ 5 reserves entries from CQ 2's tail. ``sqhd`` takes the head of the previous
       entry's SQ.
     - high
     - kh_cpl names the CQ with its grant and the SQ with its request take, and names the SQ again in every cycle
       that I1 waits. kh_cpl and kh_sqarb assert that each read belongs to the queue of the stage that takes it.
     - ``cpl``, ``cpl_merge_reserved_tail``, ``sqarb``
   * - RG-2
     - The ``cq_free`` qid comes from the record RAM output in stage C. If a stage of kh_sqarb held, the count
       that reaches stage E would belong to another CQ and the credit could be too high.
     - medium
     - Stages B to E never hold, which is stated and asserted (the CQ named two cycles before stage E is its CQ).
     - ``sqarb``, ``sqarb_lag``
   * - RG-3
     - SQ 4 is deleted while its fetch waits for host read data and is created again. The old fetch's head write
       then lands on the new queue, whose flag rises, and stale entries are fetched.
     - medium
     - kh_sqarb guards the case itself, although the specification still asks firmware to wait for INFLIGHT. A
       create marks every fetch of its SQ that has not had its last beat judged, and a marked fetch is dropped at
       its end: no head write, no hand-off, no halt, and its counts are taken back. A create or delete also cancels a grant
       of its SQ still in the pipeline. A configuration waits out the cycle after a last beat, so a later create
       meets the head write inside kh_regs, which kills it.
     - ``top_sq_recreate_fetch`` (the case with a fetch that waits 6,000 cycles for its data),
       ``sqarb_recreate`` (create in flight with OKAY and SLVERR data, at each offset from the last beat and
       with the grant in stages C to F)
   * - RG-4
     - Register files read in every cycle, idle cycles included, cost read power in a unit that is never gated.
     - low
     - The lane copies are read only with their operation. The 14 copies behind kh_sqarb, kh_cpl and the firmware
       view are still read in every cycle, because no read enable port was added.
     - ``regs`` (the simulation model scrambles data read without an enable)
   * - RG-5
     - If kh_cpl offered a posting before its tail write, the two-cycle delay of postings in kh_sqarb would let the
       credit be too high for one cycle.
     - low
     - kh_cpl's posting queue is pushed at G4 and has a registered output, so a posting comes no earlier than its
       tail write. The testbench of kh_sqarb offers both in the same cycle.
     - ``sqarb``
   * - RG-6
     - Firmware writes PTR_QID and reads PTR_SQ in the next transfer, and could see the previous queue.
     - low
     - PRDATA is registered at the end of the access cycle, at least two cycles after PTR_QID changes, and the
       register file data is valid one cycle after it. No change.
     - ``regs``

Storage of kh_ptrwalk
---------------------

The move of the walkers' list entries from flops into one register file of list beats, with a head queue per walker
(doc/units/kh_ptrwalk.rst), was reviewed from its design note by a reviewer who had only the requirements, the
plan and the note, before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PW-1
     - An SGL Read whose segments each hold one data descriptor in lane 1 of a beat and the Segment descriptor in
       lane 0 of the next beat, while the walker waits at its chunk gate for a ready chunk and keeps fetching. If a
       link entry left its row when its beat arrived, each segment would add 2 rows but only 1 held entry, so the
       fifth group would need 10 of the 8 rows of the walker, and rows of the first group would be written again
       before they are read, giving wrong host addresses.
     - medium
     - A link entry stays in its row, is read into the head queue and is skipped by the walker, and it counts as an
       entry in hand, as it did in the entry queue. Rows in use therefore never exceed the entries in hand, at
       most 4 when a group is issued, and a group takes at most 4 rows. The list unit asserts at every issue that
       the group fits in the 8 rows.
     - ``ptrwalk``, ``ptrwalk_seed2`` (phase with one descriptor per segment at odd 16-byte offsets behind a
       ready chunk held back 3,000 cycles, default build, which prints the most rows in use), and the row
       assertion in both builds
   * - PW-2
     - The note estimated 30,000 to 35,000 cells at the layout size against about 30,000 for one layout, and
       planned nothing that closes the gap.
     - low
     - The segment register of each walker no longer holds its own copy of the chunk header. The header on the
       walker's output comes from its header register and the job, and a chunk is opened only when the segment
       register is free. The measured size is given in doc/synthesis.rst ("Cells of kh_ptrwalk by module").
     - ``make synth SYNTH_TOPS=kh_ptrwalk KH_BUILD=small NUM_CORES=1``, ``ptrwalk``, ``ptrwalk_seed2``

Chunk gate of kh_ptrwalk
------------------------

A walker now opens a chunk only when the entries it holds cover it, or when its list has nothing more to give,
and it reads SGL descriptors ahead into a queue of 64 decoded entries while it waits at the gate
(doc/units/kh_ptrwalk.rst). The design note was reviewed by a reviewer who had only the requirements, the plan and
the documents, before its RTL was written. PT-4 was found by the new entry-wait check of ``ptrwalk`` on the first
RTL, and it was present in the earlier gate as well.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PT-1
     - A Write with 512 SGL data blocks of 64 bytes in one Last Segment that starts 10h into a 128-byte block.
       Groups of 7 and then 8 descriptors bring the reservations to 63, the next group of 8 does not fit the
       66 places, and 63 blocks do not cover the 4096-byte chunk. If the gate waited for 66 reservations it would
       wait for ever, and every walker could be taken this way.
     - hang
     - A group is also cut at the places left, so the reservations reach 66 when the chunk needs more. A chunk that
       still is not covered opens when no read is in flight and no place is left, or when the list is finished.
     - ``ptrwalk`` (64-byte blocks in one segment from 10h, and from an aligned list with 4160-byte chunks, both
       directions, which must open covered, and 1-byte blocks, which must open short)
   * - PT-2
     - A 4104-byte chunk can need 66 entries of at least 64 bytes (a block of 4105 bytes, then 65 blocks of 64),
       one more than the note stated, so it would open short of entries.
     - low
     - Every place counts: the 64 queue places and the 2 head queue places hold 66 reserved entries besides the
       current one. Only a good link gives its place back, when it is decoded.
     - ``ptrwalk`` (that command on every walker at once, which must open covered)
   * - PT-3
     - A link dropped at decode would hide its own errors (a chained PRP list pointer with an offset, a misplaced
       or misaligned segment descriptor), so the command would walk on through memory read from a bad pointer.
     - high if built so
     - Only a good link is dropped. A link that fails a check is decoded as a bad entry in its place in the queue,
       its list unit does not follow it, and the walker reports it when it reaches it, after every segment before
       it.
     - ``ptrwalk`` (every PRP and SGL error on Reads whose walker waits 3,000 cycles at its gate for a ready
       chunk, so the bad link is decoded long before the walker reaches it)
   * - PT-4
     - Two list reads of a walker return in the opposite order. The bytes of the younger group were counted at its
       arrival, so the gate could open a chunk whose next entries were still in the older group, and the walker
       then waited for host memory inside the chunk.
     - medium
     - The list unit counts the bytes of a group that returns first apart, and adds them when the older group is
       complete. The slot of such a group is not reused until then.
     - ``ptrwalk`` (a walker waiting inside a chunk that opened covered, for an entry that is in none of the rows,
       the decode or the queue, fails the test)

The rule now holds for chunks of data blocks of 64 bytes or more, which need at most 66 entries. L-2 is fixed for
them, DR2-1 to DR2-6 and L-1 still hold as reviewed (the lock and pass rules of the channels are unchanged), and
DR2-7 is closed by a count of 21 bits. ``ptrwalk`` runs one SGL walk of one 64-byte block per segment beside three
PRP walks in each direction and fails when the mean PRP latency grows by 480 cycles or more, and
``top_sgl_walk_latency_64`` does the same at the top level. Run by ``dv/run_tests.py`` against the RTL before the
change (``--rtl-dir``), the unit phase toward the buffer measured a growth of 7,404 cycles and the top-level test
19,293 cycles, and both failed. On this RTL the unit phases give -5.8 and 31.6 cycles (seed 1) and the top-level test 272
cycles. The 272 cycles are taken to be the time for which the SGL walker holds the channel while it sends the 64
segments of a covered chunk, which was reasoned from the design and not traced.

Storage of kh_cmdctx
--------------------

The per-tag state of kh_cmdctx_retire moved from flops into a register file behind a three-stage update pipeline,
its retire arbiter became a retire queue, the order queues, the context RAM and the error RAM became register
files, and the class credits of kh_sqarb and of the media job store became one module. The design was reviewed from
its note by a reviewer who had only the requirements, the plan and the note, who found CX-1 to CX-4. CX-5 and CX-7
were found by unit tests on the first RTL and CX-6 by reasoning. SA-6 is the row of the storage review of the plan that
this design answers.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CX-1
     - A queued Write is cancelled by an abort or an error while every walker is busy. Its tag stays at the head of
       the Write walk queue with its ready bit set, and nothing pops a head that is cancelled, so every later Write
       waits for ever.
     - high
     - A head whose command is cancelled or no longer holds a ready Write is dropped without a pipeline slot
       outside a drain, and an assertion requires the drop in the same cycle.
     - ``cmdctx_abort`` (abort of held Writes), ``cmdctx_random``, ``top_abort_storm``
   * - CX-2
     - A retire pushes tag 20 into an empty register-file queue, and the head is read from the entry written in
       the same cycle, which returns old data, so an old or random tag is completed and tag 20 never is.
     - high
     - A push into an empty queue with no read in flight goes to the head register. The file is read only while it
       holds an entry written in an earlier cycle, and the head is taken in the cycle after its read. A shadow
       queue in simulation asserts that the head is always the oldest entry.
     - every ``cmdctx_*`` test (shadow queue assertion), ``cmdctx_retire`` (300 commands finish while completions
       are held back)
   * - CX-3
     - An error event and an abort of one command meet at the pipeline in one cycle. The note said that the error
       went first, but the order it gave put a fresh abort ahead of a fresh event, so the abort would be the
       first error and the completion status would not follow the stated rule.
     - low
     - A fresh event goes ahead of a fresh abort, and an abort goes ahead of events and media jobs only after it
       has waited four cycles, so its wait is bounded. doc/units/kh_cmdctx.rst states the order.
     - ``cmdctx_abort`` (earlier error wins). The same-cycle case is not forced by a directed test.
   * - CX-4
     - The round robin over ready Reads stays a 512-way arbiter, with no cost or reason given.
     - low
     - Replaced since by a queue of Reads in the order their chunk 0 became ready (``u_read_order`` in
       kh_cmdctx_walk), so no 512-way arbiter is left.
     - ``top_perf_seq``
   * - SA-6
     - An abort compares SQID and CID several cycles before the pipeline sets the cancel bit. The tag retires, is
       returned and is given to a new command in between, and the new command is cancelled.
     - low
     - The abort passes the tag state pipeline, and its S2 sets the cancel bit only if the compare matched, no
       context write to the tag came from the context read up to and including that cycle, and the tag is in
       flight there.
     - ``cmdctx_abort`` (abort held between its compare and its pass while its tag retires and is reused, swept
       over 48 offsets; each of aborted, refused after the retire and refused after the reuse is reached)
   * - CX-5
     - The admin mailbox holds eight entries and firmware waits for an abort result before it pops it. The full
       mailbox stops the I/O entry in S3, the held entry in S1 keeps the CID port for its lookup, and the abort's
       lookup never gets the port, so the abort never ends. Found by ``cmdctx_random_seed3`` on the first RTL of
       this design, whose timing reached the case. The entry pipeline had the same wait before.
     - high
     - Only an admin entry waits for mailbox room in S3. An admin entry needs an admin tag, so it never meets a
       mailbox that holds all eight.
     - ``cmdctx_random_seed3``
   * - CX-6
     - A job is taken by kh_media while the one taken before it still waits for its pipeline slot behind a commit,
       and a committed job sent straight to the offer register is taken in the next cycle. A one-entry holding
       register would be overwritten. Found by reasoning while the straight path was kept open.
     - medium
     - Taken jobs wait in a queue of two. The job store picks and drops nothing while one is held and sends
       nothing straight while two are held, and an assertion checks that a taken job always finds room.
     - every ``cmdctx_*`` test and top-level test (assertion in kh_cmdctx_retire)
   * - CX-7
     - Two error events of one command come from two sources four cycles apart. The first waits in its port
       register while the pipeline slot goes to a commit and walk jobs, the second arrives, and the round robin
       over the sources takes the second first, so the later error is recorded as the first. Found by
       ``cmdctx_random`` in the lean build.
     - medium
     - The event intake takes the oldest waiting port register, with an age order of the six sources, so events
       keep the order in which the ports took them.
     - ``cmdctx_random`` (lean), ``cmdctx_retire``

Storage design of kh_buf
------------------------

The move of kh_buf to sizes that follow ``kh_cfg_t``, with the slot owners in
register files, a two-stage slot allocator and one request register per
crossbar port, was written up as a design note and read by an independent
reviewer, who had the requirements, the plan and the note and no RTL. The
reviewer found BF-1 to BF-3. BF-4 was found by the unit test on the first RTL.
SA-4 and SA-7 are the two rows of the storage review of the plan that this
design answers.

.. list-table::
   :header-rows: 1
   :widths: 8 42 10 25 15

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - BF-1
     - Firmware reads SLOT_STATE of a FREE slot that was never allocated since reset. Its owner entry was never
       written, so the register file returns random data (unknown at gate level), and a model started from random
       initial state disagrees.
     - low
     - A FREE slot, and a slot number at or above ``Cfg.slots``, reads 0 in every field. The owner is ANDed with
       "not FREE" as registered with the read.
     - ``buf``, ``buf_small`` (every SLOT_STATE after reset, after a reset in mid-traffic and after a clear)
   * - BF-2
     - The derivation of caps and reserve breaks its own bound below 16 slots: at 8 slots with 4 walkers the
       open reads, firmware slots, held slot and walkers need 9 slots, and at 4 slots the read cap is below the
       reserve, which wraps an unsigned difference. The formal configuration was typed in, not derived.
     - low
     - The rule is stated to hold from 16 slots with 4 walkers up. kh_buf_alloc checks at elaboration, in signed
       arithmetic and with a message, that the read cap exceeds the reserve, that the reserve covers the walkers
       and that open reads, firmware slots, the held slot and one slot per walker fit in the slots. The formal
       configuration sets its own caps, which meet the same checks.
     - ``make lint``, ``make lint KH_BUILD=small``, ``make elab``, ``make formal PROOFS=buf_alloc``
   * - BF-3
     - Port 1 takes a chunk read only with the allocator's answer, so a chunk start costs the grant and the
       execute cycle plus up to four cycles of round robin. If the next chunk cannot start while the current one
       is read, every 4 KiB chunk loses up to 5 of 128 cycles of port 1, which the host-side payload targets
       cannot afford.
     - low
     - The next chunk's drain operation runs while the current chunk is read, and its answer waits in a
       one-entry register. The next chunk starts in the cycle after the current chunk's last read.
     - ``buf`` (four ports at once: port 1 at 0.988 beats per cycle, as before), ``top_perf_rand`` (99.3%, as
       before). ``top_perf_seq`` Reads fell from 88.8% to 85.4% on this allocator (doc/known_issues.rst)
   * - BF-4
     - The buffer is full with 32 read and 96 write slots. A free of a write slot opens one slot while kh_media
       waits with a read allocation that was offered only every other cycle. In a cycle without it, port 0 takes
       the slot as its held slot, and the allocation waits for good.
     - high
     - kh_media offers its allocation in every cycle until it is answered, so the allocation is in the execute
       stage whenever the slot opens and the held slot is taken only in a cycle without a successful
       allocation. The allocator drops the offer granted in the cycle of the answer. An allocation that meets
       port 0's claim at the owner table's write port gets a retry, not a refusal.
     - ``buf`` (caps part: a read allocation waits at a full buffer and gets the freed slot)
   * - SA-4
     - A Write chunk with a bad guard on its last block. If the slot's fate waited for the cancel bit, port 0
       could hand the slot to kh_media before the cancel arrives.
     - medium-high
     - Already in the design, now stated and tested: kh_pi sets ``err`` on the last metadata beat of a chunk in
       which any check failed, and port 0 frees the slot instead of handing it on. The fill goes out only with
       the answer to a hand-off, never for a free. The cancel bit only stops the chunks that follow.
     - ``pi_buf`` (kh_pi into kh_buf with ``cancel_i`` low: 512+8 and 4096+8 formats, bad guard on the last
       block, no fill, slot free, next chunk handed on)
   * - SA-7
     - At 8 banks of 256 rows there are 16 slots, and full-size caps never bind, so commands without a walker take
       every slot and the walkers wait for good.
     - low
     - The bank count is a power of two from 4 to 128, and the slot count, the caps and the walker reserve are
       derived (``kh_buffer_cfg``) and checked at elaboration. The layout size is 8 banks of 256 rows with caps
       12, 12 and 2 and a reserve of 4.
     - ``top_mixed_small`` (every I/O tag held, all 16 slots in use, every completion and data byte checked)

Sequential payload changes
--------------------------

Three changes for the sequential payload target were reviewed from their design note by a reviewer who had only the
requirements, the plan, the documents and the note, before their RTL was written: a Read without a walker allocates
only its chunk 0, kh_dmard's drain prefers a stream whose head chunk is fully issued, and kh_media sends an allocation
for a command without a walker only when kh_buf can grant it at once. The reviewer found SQ-1 to SQ-3. SQ-4 was found
by reasoning after the note was written, and its fix was added to the note before the review. The rows DR-15, DR2-1
and DR3-3 above were restated for these changes. The fix of SQ-2 was built from the reviewer's proposal after a layout-size test hung, and its RTL
was not reviewed.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SQ-1
     - At the layout size 12 write slots wait for their status, walker Read A holds one MEDIA slot and port 1
       holds three, so all 16 slots are in use while the read class is at 4, below the open limit of 8. kh_media
       sends chunk 0 of Read C, which waits in kh_buf's pending register for a free slot, and A's next allocation
       waits behind it until the host or the back end frees a slot. The same happens at the default size with 96
       write slots waiting.
     - medium
     - kh_media also counts the write and DSM slots that it holds (from the fill to the free) and sends a chunk 0
       allocation only while the slots that the read, write and firmware paths may hold leave a FREE slot:
       held + delivered + 4 + written + 4 + firmware cap below the slot count. kh_buf is not changed. kh_nvme
       asserts that an allocation without a walker is answered within 32 cycles.
     - ``media`` (no free slot: write class at its cap and four walker Reads fill the buffer, and the stand-in
       buffer fails any allocation without a walker that it cannot grant at once; it fails on a copy of the RTL
       without the free-slot condition), the kh_nvme assertion in every top-level test
   * - SQ-2
     - At the layout size (8 read tags, no per-stream reserve) streams B and C issue bursts of chunks whose last
       bursts are not issued, the drain starts stream A on its one complete burst, and B takes the freed tag. A
       cannot issue the burst that the drain waits for. The note had stated DR-3 as holding with the new pick.
     - medium (a hang at the layout size)
     - At the layout size 2 tags are kept for the chunk that the drain is locked on while it still issues, and
       any other burst takes a tag only while more than 2 are free, as the reviewer proposed. It was first left
       out, and ``top_small_mixed`` then hung with every walker held and no completion, which this rule ends.
       The default size keeps its reserve of 2 tags per stream and is not changed.
     - ``top_small_mixed`` (it hangs on the RTL without the rule), the other layout-size top-level tests,
       ``dmard_small`` (whose reserve check still reports the per-stream reserve as not run)
   * - SQ-3
     - With chunk 0 only, the re-derived read-cap tests drain with 52 slots held by kh_media and no allocation
       waiting at the cap, so no top-level test drains at the read cap in the configuration that still needs the
       scrub of DR3-3.
     - low
     - Layout-size forms of the two tests drain once the read class is at its cap of 12 with a request
       outstanding. They do not reach the state in which only the scrub can answer the allocation, because port 1
       still frees delivered chunks in the drain: a copy of the RTL that scrubs only cancelled Reads passes them,
       and a precondition of all 12 read slots held by kh_media was not reached in 300,000 cycles. The case rests
       on the ``media`` unit test, which fails on that copy.
     - ``media`` (drain at the read cap), ``top_disable_reads_cap_small``, ``top_flr_reads_cap_small`` (drain at
       the cap only)
   * - SQ-4
     - A walker takes the last chunks of a Read at low load, kh_media releases the context and goes idle, and the
       chunk reads reach port 1 while kh_media's clock is off. The pulses that count them are lost, the count of
       delivered chunks stays high, and at the layout size two such losses stop every later chunk 0 allocation.
     - high
     - kh_media reports busy while its count of delivered chunks is not zero, and the top level also wakes it
       on each pulse. kh_nvme asserts that kh_media's clock is enabled in every cycle with a pulse.
     - the kh_nvme assertion in every top-level test, ``top_idle_power``

Bounded tag fence
-----------------

The fence was changed to count the chunk ends and fills on the host-to-media
path instead of waiting for kh_pi and kh_buf to be idle. The change was written
up as a design note and read by an independent reviewer, who had the
requirements, the plan, the documents and the note and no RTL, and who worked
the cases TR-1 to TR-5 through it again. The reviewer found FE-1 to FE-3, which
are in the design as built.

.. list-table::
   :header-rows: 1
   :widths: 8 42 10 25 15

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - FE-1
     - The only old chunk end X leaves kh_pi in cycle c, which brings the kh_pi countdown to zero. If the step moves
       to port 0 in the same cycle, it loads port 0's count without X, the batch is freed two cycles later, and the
       next Write on the tag clears the cancel bit while X is still in port 0, which hands its slot to kh_media as
       the new Write's chunk.
     - high
     - A step moves in the cycle after its countdown is zero, and loads the next segment's registered count less
       that segment's exit of the same cycle. The formal harness follows every item that was on the path at a
       return and fails if its tag leaves the fence before they are gone.
     - ``cmdctx_fence`` (no tag reused while a chunk end of its cancelled old use is on the path; it fails
       with this fault applied to a copy of the RTL), ``make formal PROOFS=cmdctx_tags``
   * - FE-2
     - The counts follow handshakes of other units, but kh_cmdctx's clock can stop between a cancelled Write's
       retire and its tag's return, while its last chunk end still moves. A missed exit leaves a count too high for
       good, and a missed entry with a counted exit leaves it too low, so a later batch is freed early.
     - high
     - ``busy_o`` stays high while any count is not zero or a tag is fenced, and chunk ends enter kh_pi only while
       their command or firmware transfer is in flight. kh_nvme asserts that kh_cmdctx's clock runs in every cycle
       with a count event outside a drain. In a drain an exit at a zero count is ignored, and the clear zeroes the
       counts with the path.
     - the kh_nvme clock assertion in every top-level test, ``top_stale_fill``
   * - FE-3
     - kh_pi holds a failed chunk's final beat until kh_cmdctx takes its error event, and the event intake can wait
       for firmware to read XFER_EVT. A tag fenced behind that chunk then waits as long as firmware does, past any
       bound in cycles.
     - low
     - None in the design: the bound of 5,448 cycles is stated over cycles in which the path is not held, and
       such a hold is one of the excluded cases. The bound in exits, which kh_cmdctx_tags asserts, still holds.
       Listed in doc/known_issues.rst.
     - not tested

Late review of the sleep, the error order and the layout-size tag reserve
-------------------------------------------------------------------------

Three changes were built before any review: the sleep of an SQ whose CQ has no credit, the order of kh_buf's internal
errors ahead of their done events, and the tag reserve of kh_dmard at the layout size with the chunk 0 rule of
kh_media. A reviewer with the requirements, the plan and the documents, and no RTL, then worked cases through each.
The findings, and what was done about each, are below.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - SL-1
     - SQ 1 and SQ 2 share a CQ. SQ 1's fetch takes the whole credit and its last beat returns SLVERR while SQ 2's
       grant is in stage D, E or F. The failed fetch returns the credit and wakes only the SQs that are asleep, so
       SQ 2's grant finds no credit, goes to sleep, and no later event wakes it.
     - medium
     - None needed in the RTL: the failed fetch is already one of the events that mark the grants in stages D to
       F, so such a grant is cancelled rather than put to sleep. The unit document left it out of the mark rule
       and now names it.
     - ``sqarb_sleep_fetch_error`` (SQ 2 in stages B to F and asleep; three copies of the RTL, each without the
       mark of one stage, fail it)
   * - SL-2
     - A zero-credit grant goes to sleep in the decode cycle of a CQ head doorbell of its CQ. The doorbell wakes
       kh_sqarb only while an SQ sleeps, so this one does not, and the head write reaches kh_sqarb two cycles later
       only if kh_pm still holds its clock enable then.
     - low
     - The top level wakes kh_sqarb at the doorbell's decode and again in the next cycle while an SQ sleeps, and
       postings are counted in ``busy_o`` through their two delay cycles. kh_nvme asserts that kh_sqarb's clock
       runs when a CQ head write is reported while an SQ sleeps, and in both delay cycles of a posting. The old
       wiring met the assertion too, through kh_pm's hold, so no failing test shows the case.
     - the kh_nvme assertion in every top-level test, ``top_cq_full_idle``
   * - SL-3
     - The 4-cycle rule for a CQ head doorbell is stated for the request of every SQ that waits on the CQ, but
       ``top_cq_full_sleep`` measures ``pm_clk_en_o[0]`` with one SQ.
     - low
     - No design change. ``top_cq_full_idle`` measures the request bit of both SQs that wait on its CQ. A test with
       three or more SQs on one CQ has not been written.
     - ``top_cq_full_idle``
   * - EO-1
     - Walker 0 finishes a 4 KiB I/O Write whose EvHostDone waits at kh_cmdctx when the header of walker 1's one-beat
       firmware transfer reaches port 0. The hold rose only in a cycle in which no event of kh_dmard waited, so
       the transfer's own EvHostDone, loaded into kh_dmard's event register right behind the I/O done, passed
       first. XFER_EVT then reports success, and a failed slot check is dropped or lands on the tag's next
       transfer.
     - medium
     - The top level counts the firmware headers that have left kh_dmard and not yet been taken at port 0, and
       holds the events of admin tags while that count is not zero or ``fw_hold_o`` is up. The hold rises in the
       cycle after a header leaves, while a transfer's done is offered at least two cycles after its final beat,
       so the hold is always up first. An event offered before the hold rose stays offered. The clause on waiting
       events is gone, and I/O events are no longer held. kh_nvme asserts that no done event of an admin tag is
       taken while its firmware chunk is open or its check error is untaken.
     - the kh_nvme assertion, ``top_admin_xfer_slot_load`` (both builds); neither this timing nor that of EO-2 was
       reached by the test on the RTL before the fix, so no run shows the fault
   * - EO-2
     - In the default build a firmware header can still be in kh_pi's output skid, behind the final beat of a
       Write chunk that waits for port 0, when kh_dmard reports the transfer done, so ``fw_hold_o`` is still low.
     - medium
     - The fix of EO-1, which starts the hold where the header leaves kh_dmard.
     - as EO-1; a probe counter in ``top_admin_xfer_slot_load`` shows that no run placed the header in kh_pi
       at the done
   * - EO-3
     - kh_media's done event must wait for every slot operation that its statuses produced, including one formed in
       the same cycle, and no test has the stand-in buffer refuse an operation.
     - low
     - The RTL counts a status one cycle after its operation is granted into the queue and registers the done
       once more, so the operation is visible before the done can load. The rule is stated in the kh_media
       document and asserted in kh_media. The unit phase with a refused operation has not been written.
     - the kh_media assertion in ``media`` and the top-level tests
   * - RS-1
     - At the layout size only the chunk that the drain is locked on may take one of the last 2 tags. If a stream
       that may not take a tag kept the issue slot because it has a segment and AR room, the locked chunk would
       never issue its next burst and no tag would be freed, the hang of SQ-2.
     - medium
     - None needed for the reading: a stream's issue request already includes the tag rule, so a stream that may
       not take a tag gives up the slot in the same cycle. Its wait was bounded only by the AR backpressure,
       because grants to other streams and end marks could move the round robin past it, so the locked chunk's
       stream now goes ahead of the held stream and the round robin at the layout size. The new check then found
       that in the flush cycle at the end of a chunk a burst of the next chunk could take a kept tag, and that
       cycle no longer counts as issuing. An assertion in kh_dmard_issue bounds the wait at 2 cycles with AR room.
     - ``dmard_small`` (two deliberate test faults on copies of the RTL, the flush cycle counted as issuing and the
       held stream keeping the slot without the priority, each fail it)
   * - RS-2
     - No unit test checked the locked-chunk reserve, and ``dmard_small`` reported its reserve check as not run.
     - low
     - ``dmard_small`` checks at every issue that no burst outside the locked chunk takes a tag while 2 or fewer
       are free, and a phase stalls the drain with 8 streams open and then makes the locked chunk's held burst
       take a kept tag while another stream holds the issue slot.
     - ``dmard_small``
   * - RS-3
     - At the layout size the free-slot condition of the chunk 0 rule fails while Writes hold 6 or more write
       slots, so a sustained Write stream can keep every new Read from its chunk 0 without a bound.
     - low (layout size only, a wait)
     - None yet. A fix changes the slot budget that SQ-1 was reviewed against. Listed in doc/known_issues.rst.
     - not tested

Chunk delivery
--------------

The case below was found by ``top_sgl_list_stall`` and traced with a probe of the delivery channel. Its fix has
not been through an independent review.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - HL-1
     - A 16 KiB SGL Read with one 64-byte data block per segment has its chunks 0 and 1 in its walker's two hold
       places while the walker reads 64 list entries one by one. kh_media loads chunk 2 into its one delivery
       register, where it stays for about 30,000 cycles, and the ready chunks of three PRP Reads on other
       walkers wait behind it (8,127 cycles on average against 2,409 alone).
     - medium
     - kh_media loads a chunk for delivery only when its walker has a free hold place (``rd_chunk_room``). Only
       the delivery register fills that place, so a loaded chunk is always taken.
     - ``top_sgl_list_stall`` (it fails on the RTL before the fix); the unit testbenches tie the new input to 1
       and do not check it


List reads at the end of a command
----------------------------------

The case below was found by reasoning from the rule of "Entry checks" in doc/interface.rst that every transfer
already issued finishes before the command completes, and then shown by the top-level tests named with it. Its fix
was later read in its RTL by an independent reviewer (EC-5).

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - LR-1
     - A 32 KiB Write whose 2-beat PRP list read answers SLVERR on beat 0 and returns beat 1 300 cycles later, or a
       40 KiB Read stopped by a media error or an abort while its PRP list or SGL segment read is out. The walker
       offers its end mark as soon as its error event has left, the done event of the host phase follows it, and
       the completion entry is written while the host still owes beats of the list read, although the host may
       reuse the list once it sees the completion.
     - medium
     - The walker offers its end mark only when every list read of its own has its last beat, after an error, a
       cancel, a drain or the normal end of the walk. An assertion in kh_ptrwalk_walker checks it.
     - ``top_list_slverr_late``, ``top_list_media_error``, ``top_sgl_segment_media_error``, ``top_list_abort``
       (each fails on the RTL before the fix)
   * - LR-2
     - With the fix of LR-1, a walk that has ended normally waits in its mark state for a list read that it issued
       ahead (an SGL segment read past the data it needs). When that read answers SLVERR, the walker raised no
       error event in that state, so the command completed with success although a read of its own had failed.
       Found by the ``ptrwalk`` testbench in its coverage build (end mark before the error event).
     - medium
     - A list read that fails while the end mark waits for it raises Data Transfer Error, unless the command has
       already stopped on an error, a cancel or a drain, so no command gets a second error.
     - ``ptrwalk``, ``ptrwalk_seed2`` (default build with coverage, random traffic with cancels and list errors)


Entry channels per kind, the ready wake of kh_sqarb and the end mark hold
-------------------------------------------------------------------------

Three changes were read in their RTL and notes (kh_sqarb_fetch, kh_sqarb, kh_cmdctx, kh_cmdctx_entry,
kh_ptrwalk_walker and kh_ptrwalk_list, with the unit documents and "Commands in flight" in doc/interface.rst) by an
independent reviewer with the requirements, the plan, the specification and the RTL. The reviewer worked the cases
below through them cycle by cycle and added ``top_admin_burst`` and ``top_admin_wait_idle``. Both fixes are in the
design, and both tests pass.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 26 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - EC-1
     - Eight Get Features are rung with one doorbell, every admin tag is free and nothing else runs. The fetch takes
       all eight entries, but the admin cursor starts an entry only while the 2-entry admin queue is empty, so the
       entries leave the fetch buffer about one every 3 cycles and the eighth is still not in the mailbox 32 cycles
       after the last R beat (7 entries at the read of MBOX_STATUS issued at the bound, 8 about 12 cycles later).
       The 32-cycle rule of "Commands in flight" is missed. The RTL before the change meets it in the same test.
     - low
     - The admin queue has the depth of the I/O queue (4, an entry started at 2 or fewer), so that admin entries
       stream at one per 2 cycles as before.
     - ``top_admin_burst``
   * - EC-2
     - Firmware holds all 8 admin tags (8 Get Features left in the mailbox) and the host rings 2 more admin entries.
       One waits in the admin port register of kh_cmdctx and one in the admin queue of kh_sqarb_fetch, which keeps
       ``busy_o`` of kh_sqarb high (``sqe_valid_o`` outside a drain) and the wake of kh_cmdctx high (``sqe_valid``),
       so ``pm_clk_en_o`` reads 003h 500 cycles after the last fetch and ``pm_quiesce_ack_o`` does not rise within
       5,000 cycles of the request. Admin commands held by firmware must not hold off a quiesce, and every request
       must fall within 32 cycles. The RTL before the change fails the same test, so the change neither caused nor
       cured it.
     - medium
     - Fixed. kh_sqarb already counts each admin entry from its fetch to the return of its tag (the in-flight count
       of SQ 0), which is the admin tags in use plus the admin entries fetched without a tag. The admin SQ requests
       only while that count is below 8, and its fetch is sized to the difference, as the CQ credit sizes an I/O
       fetch. The two entries then stay in the SQ, kh_sqarb and kh_cmdctx go idle, and the tag return on
       ``sq_ret_i`` (a firmware completion) or a clear lets the admin SQ request again. No new port was needed.
       Leaving an entry that waits for a tag out of ``busy_o`` and the wake was not chosen, because the quiesce
       would still wait for it.
     - ``top_admin_wait_idle`` (now expects the 2 entries to stay in the SQ, and fails on the RTL before the fix)
   * - EC-3
     - No fault found in the rest of the hand-off. Worked through: an admin fetch completing while the I/O cursor is
       between the halves of an entry (the high half is read next, then the admin entry), both queues full, R writes
       taking the port between two halves, a clear in the cycle a cursor reads the buffer (every cursor, read-pipe
       and queue valid is zeroed), an admin SQ spread over two fetches (the one admin slot is freed only by the last
       read, so the second fetch is read after the first), a drain with the admin slot ready or mid-read, a held
       admin entry given a tag during a drain (counted in ``busy_o``, so the drain waits for it), and the SQ delete
       with entries held. ``top_admin_pass``, ``top_delete_sq_parked`` and the sqarb and cmdctx unit tests pass.
     - none
     - none
     - reasoning; the runs named
   * - EC-4
     - No fault found in ``ready_wake_o``. It comes from ``unseen_q``, which notes in a clocked cycle of a stop
       that a non-empty SQ is kept out of ``ready_q``, and it rises when the stop ends, so the end of a port or
       firmware quiesce and of a drain wake the unit even with its clock off. A doorbell during the stop clocks the
       unit, so ``unseen_q`` is loaded. The rise of the fetch enable raises no wake, so an SQ rung before CSTS.RDY
       waits for the next wake (doc/interface.rst, "Requests that meet"). An SQ left in ``ready_q`` from before a
       stop that ended with the clock off is in ``req`` and keeps ``busy_o`` high.
     - none
     - none
     - reasoning; ``top_quiesce_wake``
   * - EC-5
     - No fault found in the end mark held for list reads. A group counted in ``grp_valid_q`` has been taken by the
       AR stage of kh_ptrwalk, which holds it until the host takes it, and R beats of list reads are never held
       back, so the group ends without any other walker or the delivery channels. A walker that holds the kh_dmard
       channel lock in a chunk and waits with its end mark delays other Write chunks only until that read's last
       beat. With ``bus_master_en_i`` low the AR is not issued and the walker waits, but it already waited in
       StWaitRel for the same read before the change, and the drain waits for the AR stage in ``busy_o`` either
       way. A clear zeroes ``grp_valid_q``, the row counts and the AR stage together.
     - none
     - none
     - reasoning; the ptrwalk unit tests
