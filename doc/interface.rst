Khanka-NVMe interface specification
===================================

Khanka-NVMe is the NVMe command and data path of a PCIe Gen5 x4 SSD controller. On the host side it connects to
the application interface of a PCIe controller: a 64-bit AXI4 slave for BAR0, a 256-bit AXI4 master for host memory
and a message-write port for MSI-X. On the flash side it connects to the back end: a 128-bit AXI4-Stream pair for
media requests and status, and a 256-bit AXI4 slave through which the flash channel DMA reads and writes the data
buffer. Firmware reaches the block over APB4.

This document specifies what you see at these ports and registers. It is written so that you can build a testbench
and a reference model from it without reading the RTL. Queue entry layouts, doorbells, phase tags, PRP and SGL
follow the NVM Express Base Specification (revision 2.0) and the NVM Command Set Specification; this document gives
only the choices and limits of this block.

Clock and reset
---------------

The block has one clock, ``clk_i``, nominally 480 MHz (2.083 ns), which is the PCIe controller's application
clock. ``rst_ni`` is an active-low asynchronous reset. It is released to the logic through a two-flop synchronizer,
and every ready output stays low until the third rising edge after ``rst_ni`` rises has passed, so the first transfer
is taken at the fourth rising edge at the earliest. While the logic is in reset, every ready and valid output is low,
so no port accepts or offers a transfer. An access that arrives in the first cycle after the synchronized reset ends
is handled normally.

A reset forgets every request in flight at once, and the IDs and tags start again from the same values, so a late
response would be taken for the response to a new request. Assert ``rst_ni`` together with the resets of the PCIe
controller's application interface and of the back end. Responses to requests issued before the reset must not
arrive after it.

Ports
-----

Every AXI4 and AXI4-Stream port follows the AMBA AXI and ACE Protocol Specification and the AMBA 4 AXI4-Stream
Protocol Specification: a transfer takes place in a cycle in which valid and ready are both high, valid never waits
for ready, and the payload is stable while valid is high and ready is low.

Clock, reset and control
~~~~~~~~~~~~~~~~~~~~~~~~

==================== ========= ===== ==============================================================================
Port                 Direction Width Meaning
==================== ========= ===== ==============================================================================
``clk_i``            in        1     Clock.
``rst_ni``           in        1     Asynchronous reset, active low.
``bus_master_en_i``  in        1     PCI Bus Master Enable. While low, no new AR or AW is issued on the host master.
``flr_req_i``        in        1     Function-level reset request, a level held until ``flr_done_o`` is high.
``flr_done_o``       out       1     High from the end of the FLR until ``flr_req_i`` falls.
``fw_irq_o``         out       1     Firmware interrupt, a level (see the firmware windows).
``pm_quiesce_req_i`` in        1     Quiesce request, a level.
``pm_quiesce_ack_o`` out       1     High while the block is quiesced.
``pm_clk_en_o``      out       10    Clock-enable request of each gated unit (order below).
``dft_test_en_i``    in        1     Test enable: forces every clock gate open and bypasses the reset synchronizer.
==================== ========= ===== ==============================================================================

The bits of ``pm_clk_en_o`` are, from bit 0: kh_sqarb, kh_cmdctx, kh_ptrwalk, kh_dmard, kh_dmawr, kh_buf, kh_pi,
kh_media, kh_cpl and kh_irq.

BAR0 AXI4 slave
~~~~~~~~~~~~~~~

The signals are ``s_bar_aw*``, ``s_bar_w*``, ``s_bar_b*``, ``s_bar_ar*`` and ``s_bar_r*`` with IDs of 8 bits,
addresses of 16 bits and 64-bit data. The slave accepts INCR, FIXED and WRAP bursts of any length with any byte strobes,
and every response is OKAY. Each 64-bit beat covers two 32-bit registers, and each 32-bit half is written only if
one of its strobes is set (a doorbell takes its value from the whole 32-bit word). Writes take effect in the order
in which their beats are accepted. A read that is accepted after the B response of a write returns a value that
includes that write.

The slave serves one burst at a time. ``s_bar_wready_o`` is high only for the beats of the write burst being
served, from the cycle after the slave starts to serve it, so no W beat is accepted while a read is served. When an
AW and an AR both wait, they are served in turn, so a read waits for at most one write burst however many writes
follow, and a write for at most one read burst. A write burst is served until its last W beat arrives, so a master
that holds W back also holds reads back. The slave queues up to two B responses. While two are untaken,
``s_bar_wready_o`` stays low, so a master that leaves two B responses untaken also holds back the reads behind the
next write burst.

A W beat takes effect in the cycle after its handshake. A beat of the MSI-X table or PBA can wait longer for the
table, and the later beats of its burst wait behind it. Nothing takes effect in the cycle of a clear, although the
slave can still accept a beat in that cycle. A beat that has been accepted and has not taken effect when a clear
comes is treated as follows:

* At the clear of a controller reset, it takes effect after the clear. This is the case for a beat accepted in the
  clear cycle or in the cycle before it, and for a table beat still waiting. A doorbell among them finds its queue
  deleted and is refused.
* At an FLR clear, it is discarded, because the host sent it ahead of the FLR. It changes no register, doorbell or
  table entry and raises no doorbell event, and its burst still ends with an OKAY B response. Beats of the same burst
  that are accepted after the clear take effect.

Host memory AXI4 master
~~~~~~~~~~~~~~~~~~~~~~~

The signals are ``m_host_aw*``, ``m_host_w*``, ``m_host_b*``, ``m_host_ar*`` and ``m_host_r*`` with IDs of 8 bits,
64-bit addresses and 256-bit data. Every burst is INCR with AxSIZE of 32 bytes, AxCACHE 0000b and AxPROT 000b, is
at most 512 bytes (16 beats) and never crosses a 4 KiB boundary or, for data reads, a 512-byte boundary. Partial
first and last beats of a write use WSTRB. The block keeps ``m_host_rready_o`` and ``m_host_bready_o`` high except
for short stalls, because every read client reserves room for its burst before the AR is issued.

An AR or AW is first presented only in a cycle that follows a cycle in which ``bus_master_en_i`` was high. One
that is already presented when the enable falls stays valid until it is taken, as AXI requires, and its data and
responses complete normally.

The upper ID bits name the client, and the host may answer different IDs in any order and may interleave read data
between IDs.

============== ============ =================================== =============================================
Channel        ID bits 7:6  Client                              Low ID bits
============== ============ =================================== =============================================
AR             00           data reads (host to buffer)         burst tag, 0 to 63
AR             01           submission queue fetch              fetch slot, 0 to 15
AR             10           PRP list and SGL segment reads      walker and group
AW             0x           data writes (buffer to host)        burst index, 0 to 63
AW             1x           completion entries                  CQ identifier modulo 128 in bits 6:0
============== ============ =================================== =============================================

All completion bursts of one CQ carry the same AWID, so their B responses return in order. Data writes use one
AWID per outstanding burst, and their B responses may return in any order.

MSI-X message port
~~~~~~~~~~~~~~~~~~

==================== ========= ===== =========================================================
Port                 Direction Width Meaning
==================== ========= ===== =========================================================
``msix_valid_o``     out       1     A message write is offered.
``msix_addr_o``      out       64    Message address from the vector's table entry.
``msix_data_o``      out       32    Message data from the vector's table entry.
``msix_ready_i``     in        1     The PCIe controller takes the message.
``msix_enable_i``    in        1     MSI-X Enable of the function's MSI-X capability.
``msix_func_mask_i`` in        1     Function Mask of the function's MSI-X capability.
==================== ========= ===== =========================================================

The message port is not ordered with the host master's write channel. The block therefore sends a vector's message
only after the B responses of all completion entries that the message reports.

The port has the valid and ready rule of the AXI ports: a message is sent in a cycle in which ``msix_valid_o`` and
``msix_ready_i`` are both high, and an offer is never withdrawn. Once ``msix_valid_o`` is high, it stays high with the
same address and data until the message is taken, whatever the masks do meanwhile. The masks act with this latency:

* No offer starts in a cycle in which ``msix_func_mask_i`` is high or ``msix_enable_i`` is low. Both inputs act in
  the cycle they change, so ``msix_valid_o`` depends on them in the same cycle, through one gate.
* A vector control write acts before its B response is presented. No offer for that vector starts in the first
  cycle of ``s_bar_bvalid_o`` for that write or later.
* An offer that started before a mask acted stays until it is taken, and that message is sent. A message that has
  not been offered when its vector is masked sets the vector's pending bit instead.

A message carries the address and data that the vector's table entry holds when its offer starts. A write of the
message address or data acts before its B response is presented, like a vector control write, so an offer of that
vector that starts in the first cycle of ``s_bar_bvalid_o`` for that write or later carries the written value. An offer
that started earlier is sent unchanged. A 64-bit write that clears the mask bit and carries new message data releases
a pending message with the new data.

When ``msix_func_mask_i`` falls or ``msix_enable_i`` rises, a pending message of a vector whose own mask bit is clear
is offered at most 5 cycles later, whether or not the block was idle, unless messages of other vectors or an offer
that the port has not taken are ahead of it. Messages of other vectors leave one per cycle.

Media request and status streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The request stream ``m_mreq_t*`` and the status stream ``s_msts_t*`` carry 128-bit TDATA with TLAST. A request is
two beats with TLAST on the second, and a status is one beat with TLAST set. Their layouts are given in
`Media interface`_.

Buffer AXI4 slave
~~~~~~~~~~~~~~~~~

The signals are ``s_buf_aw*``, ``s_buf_w*``, ``s_buf_b*``, ``s_buf_ar*`` and ``s_buf_r*`` with IDs of 6 bits,
addresses of 20 bits and 256-bit data. The address map and error rules are given in `Data buffer`_. Every ready
and valid output of the slave comes from flops. W beats enter through a two-place skid buffer, so the slave can
accept up to two W beats ahead of their AW.

APB4 slave
~~~~~~~~~~

The signals are ``apb_paddr_i`` (16 bits), ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_pwdata_i``
(32 bits), ``apb_pstrb_i``, ``apb_pprot_i``, ``apb_pready_o``, ``apb_prdata_o`` and ``apb_pslverr_o``, as in the
AMBA APB Protocol Specification. The slave may extend a transfer with wait states. Registers are 32 bits wide and
word aligned. PSLVERR is returned for an unmapped address.

Controller registers (BAR0)
---------------------------

The controller registers follow the NVM Express Base Specification, section 3.1. Registers that are not listed read
as zero and ignore writes.

======== ============ ====== ===================================================================================
Offset   Register     Access Contents
======== ============ ====== ===================================================================================
0000h    CAP          RO     MQES = FFFFh, CQR = 1, AMS = weighted round robin with urgent class, TO = 20
                             (10 s), DSTRD = 0, CSS = NVM command set, MPSMIN = MPSMAX = 0 (4 KiB pages).
0008h    VS           RO     0001_0400h (1.4).
000Ch    INTMS        RO     Zero. The block signals interrupts only by MSI-X.
0010h    INTMC        RO     Zero.
0014h    CC           RW     EN, CSS, MPS, AMS, SHN, IOSQES and IOCQES.
001Ch    CSTS         RO     RDY, CFS and SHST.
0024h    AQA          RW     ASQS and ACQS.
0028h    ASQ          RW     Admin SQ base address, 4 KiB aligned.
0030h    ACQ          RW     Admin CQ base address, 4 KiB aligned.
1000h    SQyTDBL      WO     Submission queue y tail doorbell at 1000h + 8y, y = 0 to 128. Reads as zero.
1004h    CQyHDBL      WO     Completion queue y head doorbell at 1004h + 8y, y = 0 to 128. Reads as zero.
2000h    MSI-X table  RW     129 entries of 16 bytes: message address, message data, vector control.
3000h    MSI-X PBA    RO     Pending bits of vectors 0 to 128.
======== ============ ====== ===================================================================================

Only physically contiguous queues are supported (CAP.CQR is set). Queue base addresses must be 4 KiB aligned, and
the memory page size is 4 KiB.

Doorbells and their errors
~~~~~~~~~~~~~~~~~~~~~~~~~~

An SQ tail doorbell wakes only the submission arbiter. Its request rises within 4 cycles of the doorbell's W
handshake. A CQ head doorbell wakes the completion unit, and also the submission arbiter while an SQ waits for room
in a CQ. The request of every SQ that waits for room in that CQ then rises within 4 cycles of the W handshake. A doorbell write is refused, with no effect on the queue, when:

* the queue does not exist (invalid doorbell register), or
* an SQ tail or a CQ head is not less than the queue's number of entries, or a CQ head does not lie between the
  current head and the CQ tail, counted in queue order and wrapping at the end of the queue (invalid doorbell value).
  The CQ tail is the tail of the entries reserved for posting, so it may include entries whose write is still in
  flight.

A refused write is queued as an event for firmware, which reports it to the host through an Asynchronous Event
Request. Two doorbell writes to the same register take effect in the order in which they are accepted, and the last
one wins.

Enable, disable and shutdown
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When CC.EN goes from 0 to 1, the block checks CC.CSS, CC.MPS, CC.AMS and that AQA.ASQS and AQA.ACQS are not zero,
and raises an enable event to firmware.
Firmware accepts, which sets CSTS.RDY and starts fetching from the admin SQ, or refuses, which sets CSTS.CFS.

When CC.EN goes from 1 to 0, the block drains. It stops fetching and every issue point, lets every issued host burst
and media request finish, discards completions that have not yet been posted, raises a reset event to firmware and
waits for its acknowledge. It then clears the I/O queues, tags, buffer slots and the admin mailbox, and CSTS.RDY
falls. AQA, ASQ, ACQ, the MSI-X table and the firmware settings are kept. A write to the MSI-X table whose B
response was sent before the clear is in the table after it, and a table read that is in flight at the clear
returns the table's data. A PBA read in flight then returns the pending bits from before or after the clear. A media request whose first beat was
offered before the third cycle after the W handshake of the CC write that clears CC.EN is still sent, and the drain
waits until the back end takes it and returns its status. No other media request is offered from that cycle until
the clear.

When the host writes a nonzero CC.SHN, CSTS.SHST becomes 01b and firmware is told. Firmware writes the shutdown
complete bit in its window when it has finished, and CSTS.SHST becomes 10b.

A function-level reset drains the same way, with the cycle after the first cycle with ``flr_req_i`` high in place of
the third cycle after the CC write, and then clears every BAR0 register, the MSI-X table and the PBA as well.
After it, every MSI-X vector control mask bit reads 1, as the PCI Express Base Specification requires. A BAR0 write
beat accepted before the clear or in its cycle has no effect after it, whether it took effect before the clear or
was discarded at it (see `BAR0 AXI4 slave`_). A table or PBA read whose beat is waiting for the table at the clear
returns zero data with OKAY, and one whose beat has not reached the table yet returns the values after the FLR.
Firmware-window settings are kept.

Commands
--------

Supported commands
~~~~~~~~~~~~~~~~~~

Read, Write, Flush, Write Zeroes and Dataset Management run in hardware. Every other I/O opcode is completed with
Invalid Command Opcode. Every admin command is fetched by hardware and handed to firmware through the admin mailbox,
and firmware completes it.

The block holds up to 512 commands in flight, of which 8 tags are kept for admin commands. It fetches from one SQ per
read, with up to 16 fetches outstanding and at most one per SQ. Each fetch takes the smallest of these counts: 8
entries, the arbitration burst (2\ :sup:`AB` entries, no limit at AB = 7), the entries between head and tail, the
entries up to the end of the queue, the entries up to the next 4 KiB boundary, and for an I/O SQ the free entries of
its CQ less the commands already fetched for that CQ and not yet posted. A fetch that comes to no entries is not
issued.

Commands in flight
~~~~~~~~~~~~~~~~~~

A fetched entry is taken as soon as a tag of its kind is free, whatever the commands ahead of it wait for. Fetching
from an SQ therefore stops only when the tags run out or when its CQ has no credit (see `Completions`_). An admin
fetch takes at most as many entries as there are admin tags neither in use nor promised to entries already fetched,
so while firmware holds every admin tag further admin entries stay in the admin SQ, and they are fetched after a
firmware completion returns a tag. Two further
resources bound how many commands move at once. A command that finds one of them in use waits with its tag.

Admin and I/O entries never wait for each other on their way to a tag, and the entries of one SQ are taken in queue
order. While an admin tag is free, an admin entry is in the mailbox within 32 cycles of the last R beat of its fetch,
and ``fw_irq_o`` is high by then if the mailbox interrupt is enabled, whatever the I/O entries wait for. Each R beat
of another fetch that arrives in that time, and each cycle in which the entry pipeline of kh_cmdctx waits for a
completion or an abort lookup, can add one cycle.

============== ========================================== ===========================================================
Resource       Bound                                      Held
============== ========================================== ===========================================================
tags           504 I/O, 8 admin                           from the hand-off of the entry until the B response of its
                                                          completion entry
media contexts 24 Reads and 24 other I/O commands, 32 in  from dispatch until the media phase ends, for a Read until
               all                                        every chunk has its status and has gone to its walker
walkers        4                                          by a Read from the time its chunk 0 is in the buffer, by a
                                                          Write or Dataset Management from the time it has its media
                                                          context, until its data has passed
============== ========================================== ===========================================================

Commands waiting for a media context are served by the class of their SQ, as in arbitration (see the arbitration
settings of kh_sqarb in the register map): in weighted round-robin mode urgent commands first, then high, medium and
low by their weights, one weight credit per command, and in the order in which they were fetched within a class.
Reads and other commands are served apart, each with its own credits. In round-robin mode every command of a kind is
served in fetch order. Writes and Dataset Management commands waiting for a walker are served in the order in which
kh_media took their media jobs, except that a command on a tag whose previous Write or Dataset Management command was
cancelled while its walker job waited takes the place of that job, which can be ahead of jobs that became ready before it. Reads whose chunk 0
is in the buffer are served round robin by tag, and the two groups take turns.

Reads and the other commands have separate caps but share the 32 contexts, so a kind is sure of only 8 contexts
while the other kind holds its 24. A Flush or Write Zeroes that kh_media has taken waits there for its request to
be issued, and the next one waits for it. Write, Dataset Management, Flush and Write Zeroes share the other
contexts, so a Flush can wait for Writes that hold a context while they wait for a walker, and Writes can wait for
walkers held by Reads whose data the host does not take. A cancelled command that still waits for its media context
is completed without one, once it is first in its queue.

Entry checks
~~~~~~~~~~~~

An I/O entry that fails a check is completed at once with the status below and Do Not Retry set, and moves no data.
When several checks fail, the first in this table is reported.

================================================================= ============================================
Check                                                             Status (SCT/SC)
================================================================= ============================================
opcode not one of Read, Write, Flush, Write Zeroes, DSM           0h/01h Invalid Command Opcode
FUSE not zero, or PSDT reserved, or PSDT SGL in the lean build    0h/02h Invalid Field in Command
NSID zero, not a valid namespace, or FFFFFFFFh                    0h/0Bh Invalid Namespace or Format
PRINFO not allowed by the namespace format                        0h/02h Invalid Field in Command
PRP1 offset not a multiple of 4                                   0h/13h PRP Offset Invalid
CID of a tracked command in flight on the same SQ (see window 1)  0h/03h Command ID Conflict
SLBA + NLB beyond the namespace size                              0h/80h LBA Out of Range
transfer larger than MDTS                                         0h/02h Invalid Field in Command
================================================================= ============================================

The block does not support a Flush of every namespace, so a Flush with NSID FFFFFFFFh is refused like any other
command with that NSID.

Errors found while a command runs are reported with these codes:

===================================================================== ==========================================
Event                                                                 Status (SCT/SC)
===================================================================== ==========================================
PRP entry after PRP1 with a nonzero offset                            0h/13h PRP Offset Invalid
SLVERR on a data read, data write, PRP list or SGL segment read       0h/04h Data Transfer Error
SGL descriptor type not supported                                     0h/11h SGL Descriptor Type Invalid
SGL descriptors shorter than the transfer                             0h/0Fh Data SGL Length Invalid
invalid SGL segment descriptor                                        0h/0Dh Invalid SGL Segment Descriptor
guard, application tag or reference tag mismatch                      2h/82h, 2h/83h or 2h/84h
media status not OK                                                   see `Media interface`_
abort by firmware                                                     0h/07h Command Abort Requested
===================================================================== ==========================================

The first error found for a command is the one reported. PRP Offset Invalid and the three SGL statuses have Do Not
Retry set, because the same data pointer would fail again, and Data Transfer Error, the PI statuses, the media
statuses and Command Abort Requested do not. After an error, the command's data movement stops, every transfer
already issued finishes (PRP list and SGL segment reads included), and then the command completes. The host memory
that an erroneous command writes is undefined within the command's own data buffer and untouched elsewhere.

Data pointers and formats
~~~~~~~~~~~~~~~~~~~~~~~~~

PRP1 may have any dword-aligned offset. PRP2 is the second page or a PRP list pointer as the NVMe rules say, and a
PRP list pointer may itself have a nonzero offset. Chained PRP lists are supported. In the default build, SGL data
block, bit bucket, segment and last segment descriptors are supported, and bit buckets are allowed only for reads.
A data block may start at any byte address and be as short as 1 byte, and a transfer may use any number of data
block and bit bucket descriptors.

Namespaces use 512-byte or 4096-byte logical blocks with 0 or 8 bytes of metadata, carried in the host buffer as an
extended LBA. With 8 bytes of metadata, PI types 0 to 3 are supported, with the PI in the last 8 bytes of the
metadata. When PRACT is set and the metadata is the 8-byte PI, the host buffer holds data only and the block inserts
the PI on writes and strips it on reads. The guard is the CRC-16 of T10-DIF (polynomial 8BB7h, initial value 0),
computed over the block's data.

The maximum data transfer size is a firmware register, 512 KiB by default.

Completions
~~~~~~~~~~~

The completion entry follows the NVM Express Base Specification, section 4.2.4. SQHD is the SQ head at the time the
entry is formed, so it is at least the head after the command's own entry. Entries of one CQ are written in the order
in which their slots are reserved, and up to 8 consecutive entries are written in one burst. The order of completions
between CQs, and the order of completions within a CQ relative to the order of submission, are free.

A completion is written only after every data write of its command has its B response. No completion overwrites an
entry that the host has not released by a CQ head doorbell, so a full CQ waits for the host. A full CQ never blocks
the other CQs, because the fetch from an SQ is limited by the free entries of its CQ (see the fetch size above). An SQ
whose CQ has no room for another fetch waits without a clock until a CQ head doorbell of that CQ, or a completion
that leaves the CQ without using an entry of it, so a full CQ keeps no clock-enable request high.

A completion write that receives an error response halts its CQ, and a completion for a CQ that does not exist is
dropped. Window 5 gives the details of both, and window 0 gives the queue checks that keep the second from happening.

Interrupts
~~~~~~~~~~

Each CQ with interrupts enabled signals its vector. A vector's message is sent after the B responses of the entries
it reports, when the number of unsignalled entries reaches the vector's aggregation threshold, or when the oldest
unsignalled entry has waited the vector's aggregation time, counted from the AW of its burst. The admin vector, and
every vector whose coalescing is disabled, signals every completion burst. A vector that is masked, by its vector
control bit, by ``msix_func_mask_i`` or while ``msix_enable_i`` is low, sets its pending bit instead, and its message
is sent when it is unmasked.

Up to 4 messages, of any vectors, are queued for the port. Behind them each vector has at most one message waiting,
and a message that the vector would send while one waits is merged into the waiting one. One message can therefore
report several bursts, and while ``msix_ready_i`` is held low a vector sends at most one message beyond the 4 queued.

Media interface
---------------

A request is two 128-bit beats, and bit 0 of the first beat is bit 0 of the descriptor.

========= ======= ====================================================================================
Bits      Field   Meaning
========= ======= ====================================================================================
7:0       opcode  NVMe opcode: 02h Read, 01h Write, 00h Flush, 08h Write Zeroes, 09h Dataset Management.
8         fua     Force Unit Access.
9         dealloc Deallocate (Write Zeroes, and Dataset Management with its Deallocate attribute).
10        last    This is the command's last chunk.
11        pi      The namespace carries PI (Write Zeroes must write PI seeded below). 0 for Dataset Management.
15:12     -       Zero.
31:16     tag     Command tag (0 to 511).
47:32     chunk   Chunk index within the command. 0 for Flush, Write Zeroes and Dataset Management, whose one
                  request has last set.
55:48     slot    Buffer slot of the chunk (Read, Write, Dataset Management).
63:56     ns      Namespace index (0 to 7).
127:64    lba     First LBA of the chunk, or of the range for Write Zeroes. Dwords 11:10 of the entry for Flush,
                  0 for Dataset Management.
159:128   nblocks Number of logical blocks (not 0's based). 0 for Flush, the number of ranges for Dataset
                  Management.
191:160   reftag  Reference tag, dword 14 of the entry, advanced to the chunk's first block for a Read or Write
                  with PI type 1 or 2.
207:192   apptag  Application tag, bits 15:0 of dword 15 of the entry.
223:208   appmask Application tag mask, bits 31:16 of dword 15 of the entry.
255:224   -       Zero.
========= ======= ====================================================================================

The reftag, apptag and appmask fields are given for Read, Write and Write Zeroes, and are 0 for Flush and Dataset
Management and in the build without PI.

A chunk is 4 KiB of buffer data of one command and always a whole number of blocks. Chunk k of a Read or Write
starts at LBA SLBA + 8k for 512-byte blocks and SLBA + k for 4096-byte blocks. Flush and Write Zeroes send one
request for the whole command, and Dataset Management one request that names the slot holding the range list.

A status is one beat: tag in bits 15:0, chunk in bits 31:16, slot in bits 39:32 and the back-end status code in bits
47:40. The back end returns exactly one status per request, in any order, with the tag, chunk and slot of that
request. For a Write the slot named by the status is the one freed. A status is taken as its command's when
its tag has a request without a status, and for a Read only when bits 2:0 of its chunk and bits 6:0 of its slot name
a chunk of the command that waits for its status. Any other status is counted in STRAY (window 4) and dropped. The
codes map to NVMe status as follows.

============ =============================== ===================================
Code         Meaning                         NVMe status (SCT/SC)
============ =============================== ===================================
00h          success                         0h/00h
01h          write fault                     2h/80h Write Fault
02h          unrecovered read error          2h/81h Unrecovered Read Error
03h          deallocated or unwritten block  2h/87h Deallocated or Unwritten Block
04h          access denied                   2h/86h Access Denied
other        internal error                  0h/06h Internal Error
============ =============================== ===================================

For a Write, the slot holds the chunk's data when the request is sent, and the back end reads it through the buffer
slave before it returns the status. For a Read, the back end writes the slot through the buffer slave and then
returns the status. The block keeps up to 8 chunks of one Read in flight.

Data buffer
-----------

The buffer holds 128 slots of 4 KiB of data, and 64 bytes of metadata per slot. The back end sees it at the
following addresses.

================= ==================================================================
Address           Contents
================= ==================================================================
00000h to 7FFFFh  Slot s data at s x 1000h.
80000h to 81FFFh  Slot s metadata at 80000h + s x 40h: the PI records of its blocks, 8 bytes each, in block order.
================= ==================================================================

The slave accepts INCR bursts of 32-byte beats that do not cross 4 KiB. It answers SLVERR, and writes nothing or
returns zero data, for a beat with a partial write strobe, for a write to any slot but a read slot whose request was
sent and whose status has not returned, for a read of any slot but a write slot whose request was sent and whose
status has not returned, and for an address outside the map. Reads and writes of different slots are independent.
Two accesses to the same slot from the back end take effect in the order in which their beats are accepted.

Firmware windows
----------------

The APB address space is divided into eight windows of 4 KiB, selected by address bits 15:12. Window 0 is served by
the register unit itself, and windows 1 to 7 are forwarded to the units named below. Register offsets in the tables
are relative to the window base. The C header ``sw/kh_nvme_regs.h`` gives the same map as macros.

====== ============ ========== ===========================================================================
Window Address      Unit       Contents
====== ============ ========== ===========================================================================
0      0000h        kh_regs    Controller events and acknowledges, queue create and delete, doorbell error
                               events.
1      1000h        kh_cmdctx  Admin mailbox, completion posting by tag, abort, firmware transfers,
                               namespaces, MDTS.
2      2000h        kh_sqarb   Arbitration settings, per-SQ command counts, fetch error events.
3      3000h        kh_buf     Firmware slots, the 256-bit staging register, bank-access counters.
4      4000h        kh_media   Media unit status.
5      5000h        kh_cpl     Completion unit status and CQ error events.
6      6000h        kh_irq     Interrupt aggregation settings.
7      7000h        kh_pm      Power management: quiesce, reset acknowledge, time-base prescaler.
====== ============ ========== ===========================================================================

Tag and slot operations from firmware carry the enable epoch in which they were issued, and stale ones are refused,
so that firmware never touches a tag or slot that a clear has given away.

Every register is 32 bits wide and word aligned. Every APB transfer has at least one wait state. A read of window 0
returns the register values of its first access cycle (the first cycle with PSEL and PENABLE high), or of the cycle
after it when that is the cycle of a clear. An access to
windows 8 to 15, or to an offset that its window does not list, ends with PSLVERR. Reads of write-only registers
return zero. A write to a read-only register is ignored, and some windows also answer it with PSLVERR, as each
subsection says. Write whole words unless the subsection describes partial strobes for that register.

If a controller reset or FLR clear reaches a unit of windows 1 to 6 while its answer is outstanding, the transfer
ends with PSLVERR and zero data, and you must repeat it after the clear. Window 7 is never cleared. In the tables,
"kept" means that the value survives every clear, FLR included, and is reset only by ``rst_ni``.

``fw_irq_o`` is high while a bit of FW_IRQ_STATUS (window 0) is set and enabled in FW_IRQ_ENABLE. Bits 9 to 15 of
FW_IRQ_STATUS follow the interrupt level of windows 1 to 7, and each is cleared at its own window.

Window 0: controller
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 9 12 53

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - ID
     - RO
     - 4B48_0100h
     - 31:16 "KH", 15:8 major version 1, 7:0 minor version 0.
   * - 004h
     - FW_IRQ_STATUS
     - RW1C
     - 0
     - 0 enable event, 1 shutdown event, 2 doorbell event queue not empty (RO), 3 doorbell event dropped,
       15:9 interrupt level of window 7 to 1, at bit 8 + w (RO).
   * - 008h
     - FW_IRQ_ENABLE
     - RW, kept
     - 0
     - Enables of FW_IRQ_STATUS bits 0 to 3 and 9 to 15. Bits 4 to 8 read 0.
   * - 00Ch
     - CTRL_ACK
     - WO
     - n/a
     - 0 accept enable, 1 refuse enable, 2 shutdown complete.
   * - 010h
     - CTRL_STATUS
     - RO
     - 0
     - 2:0 state (0 off, 1 waiting for acknowledge, 2 sending admin queues, 3 ready, 4 refused, 5 draining),
       7:4 check bits, 8 CC.EN, 9 CSTS.RDY, 10 CSTS.CFS, 12:11 CSTS.SHST.
   * - 014h
     - CC
     - RO
     - 0
     - Copy of BAR0 CC.
   * - 020h
     - QOP_QID
     - RW, kept
     - 0
     - 7:0 queue identifier.
   * - 024h
     - QOP_BASE_LO
     - RW, kept
     - 0
     - 31:12 base address bits 31:12. Bits 11:0 read 0.
   * - 028h
     - QOP_BASE_HI
     - RW, kept
     - 0
     - 31:0 base address bits 63:32.
   * - 02Ch
     - QOP_SIZE
     - RW, kept
     - 0
     - 15:0 queue size, 0's based.
   * - 030h
     - QOP_ATTR
     - RW, kept
     - 0
     - 7:0 CQ of an SQ, 15:8 interrupt vector of a CQ, 16 interrupts enabled (CQ), 18:17 SQ priority
       (0 urgent, 1 high, 2 medium, 3 low).
   * - 034h
     - QOP_CMD
     - WO
     - n/a
     - 2:0 command: 1 create SQ, 2 delete SQ, 3 create CQ, 4 delete CQ.
   * - 038h
     - QOP_STATUS
     - RO
     - 0
     - 0 BUSY, 1 ERR, 6:4 reason of the last refusal (table below).
   * - 040h
     - DB_EVT
     - RO
     - 0
     - 31 valid, 11:10 CQ head kind, 9:8 SQ tail kind, 7:0 qid of the oldest event. Kinds are 0 none,
       1 invalid doorbell register, 2 invalid doorbell value. Zero while the queue is empty.
   * - 044h
     - DB_EVT_VALUE
     - RO
     - 0
     - 31:16 CQ head written, 15:0 SQ tail written, of the oldest event. Zero while the queue is empty.
   * - 048h
     - DB_EVT_POP
     - WO
     - n/a
     - Any write removes the oldest event.
   * - 04Ch
     - DB_EVT_COUNT
     - RO
     - 0
     - 3:0 events queued, 0 to 8.
   * - 050h
     - PTR_QID
     - RW, kept
     - 0
     - 7:0 queue shown by PTR_SQ to PTR_EN.
   * - 054h
     - PTR_SQ
     - RO
     - 0
     - 31:16 SQ head, 15:0 SQ tail.
   * - 058h
     - PTR_CQ
     - RO
     - 0
     - 31:16 reserved CQ tail, 15:0 CQ head.
   * - 05Ch
     - PTR_SIZE
     - RO
     - 0
     - 31:16 CQ size, 15:0 SQ size, both 0's based.
   * - 060h
     - PTR_EN
     - RO
     - 0
     - 1 CQ enabled, 0 SQ enabled.

Writes to read-only registers are ignored without an error. Strobed bytes are merged into the RW registers, and
CTRL_ACK and QOP_CMD act only when byte 0 is strobed.

When the host sets CC.EN, the enable event is raised and CTRL_STATUS shows the check bits: bit 4 CC.CSS is not the
NVM command set, bit 5 CC.MPS is not 4 KiB, bit 6 CC.AMS is neither round robin nor weighted round robin with
urgent class, and bit 7 AQA.ASQS or AQA.ACQS is zero. You answer in CTRL_ACK. A refusal, or an acceptance while a
check bit is set, sets CSTS.CFS. An acceptance without check bits creates the admin queue pair, and CSTS.RDY rises
once both queues are created. When a shutdown event has been handled, write the shutdown complete bit, and
CSTS.SHST becomes 10b.

To create or delete a queue, fill QOP_QID, QOP_BASE_LO, QOP_BASE_HI, QOP_SIZE and QOP_ATTR and then write QOP_CMD.
QOP_STATUS.BUSY stays set until the SQ or CQ unit has taken the configuration. Every QOP_CMD write updates ERR and the
reason. A refused command sends nothing, and the first reason in the table below that applies is given. Base, size
and the other attributes are not checked, so firmware must check them.

====== ================================================================ ===========================================
Reason Refused command                                                  NVMe status for the admin command (SCT/SC)
====== ================================================================ ===========================================
0      none, the command was accepted                                   0h/00h Successful Completion
1      any command while BUSY is set or the admin queues are created    none, repeat it when BUSY is clear
2      an unknown command, qid 0 or above 128, or an SQ create whose    1h/01h Invalid Queue Identifier
       CQ is 0 or above 128
3      an SQ create whose CQ has not been created                       1h/00h Completion Queue Invalid
4      a CQ create with an interrupt vector above 128                   1h/08h Invalid Interrupt Vector
5      a CQ delete while an SQ created on that CQ has not been deleted  1h/0Ch Invalid Queue Deletion
====== ================================================================ ===========================================

QOP_ATTR holds 8 bits of the interrupt vector, so you must refuse a vector above 255 yourself. The created queues
are tracked from the accepted commands, and every clear removes the I/O queues. Reasons 3 and 5 together keep every
created SQ bound to a created CQ, so a completion can only name a CQ that exists. Complete a Delete I/O Submission
Queue command only when INFLIGHT of window 2 shows no command of the SQ, as described there, so that no completion
of the SQ is still staged when you delete its CQ. A delete of an SQ stops further fetches and leaves its head and
tail pointers as they were, so the completions of its commands that are still in flight carry in SQHD the head that
their entries left. A create sets both pointers to 0.

Every refused doorbell beat becomes one event, so a 64-bit beat that fails in both halves gives one event with both
kinds set. An event that finds the 8-entry queue full is dropped and sets FW_IRQ_STATUS bit 3. Every clear empties
the event queue and clears QOP_STATUS and FW_IRQ_STATUS bits 0, 1 and 3.

Window 1: command context
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 13 16 9 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - MBOX_STATUS
     - RO
     - 0
     - 0 mailbox not empty, 1 transfer event pending, 15:8 entries in the mailbox, 23:16 transfer events queued.
   * - 004h
     - MBOX_HEAD
     - RO
     - bit 31 is 0
     - 31 valid, 23:16 SQID, 8:0 tag of the oldest admin entry. SQID and tag are meaningful only while valid
       is set.
   * - 008h
     - MBOX_POP
     - WO
     - n/a
     - Any write takes the oldest entry, and firmware then holds its tag.
   * - 00Ch
     - EPOCH
     - RO
     - 0
     - 7:0 enable epoch, incremented by every clear.
   * - 010h
     - CPL_TAG
     - RW, kept
     - 0
     - 8:0 tag of the completion.
   * - 014h
     - CPL_DW0
     - RW, kept
     - 0
     - 31:0 DW0 of the completion.
   * - 018h
     - CPL_STATUS
     - RW, kept
     - 0
     - 7:0 SC, 10:8 SCT, 12:11 CRD, 13 M, 14 DNR.
   * - 01Ch
     - CPL_GO
     - WO
     - n/a
     - 7:0 epoch. Posts the completion of CPL_TAG. Needs its set-up (see below).
   * - 020h
     - XFER_CTRL
     - RW, kept
     - 0
     - 8:0 tag, 22:16 firmware slot, 24 direction (1 slot to host, 0 host to slot).
   * - 024h
     - XFER_LEN
     - RW, kept
     - 0
     - 12:0 bytes, 1 to 4096.
   * - 028h
     - XFER_GO
     - WO
     - n/a
     - 7:0 epoch. Starts the transfer of XFER_CTRL. Needs its set-up (see below).
   * - 02Ch
     - XFER_EVT
     - RO
     - bit 31 is 0
     - 31 valid, 30:16 status of the oldest ended transfer (same layout as CPL_STATUS), 8:0 tag. Status and tag
       are meaningful only while valid is set.
   * - 030h
     - XFER_EVT_POP
     - WO
     - n/a
     - Any write removes the oldest transfer event.
   * - 034h
     - ABORT_ID
     - RW, kept
     - 0
     - 31:16 CID, 7:0 SQID of the command to abort.
   * - 038h
     - ABORT_GO
     - WO
     - n/a
     - 7:0 epoch. Starts the abort of ABORT_ID. Needs its set-up (see below).
   * - 03Ch
     - ABORT_RESULT
     - RO
     - 0
     - 0 done, 1 busy, 2 not aborted, 5:4 reason (0 aborted, 1 no command with this SQID and CID is in flight,
       2 the command found completed, or its tag went to another command, before the abort acted, 3 earlier
       error), 24:16 tag found.
   * - 040h
     - OP_STATUS
     - RW1C
     - 0
     - Refused operations: 0 stale completion, 1 stale transfer, 2 stale abort, 3 bad completion, 4 bad
       transfer, 5 pop of an empty mailbox, 6 refused namespace format, 7 abort while busy.
   * - 044h
     - IRQ_EN
     - RW, kept
     - 3h
     - 0 mailbox not empty, 1 transfer event pending.
   * - 048h
     - MDTS
     - RW, kept
     - 7h
     - 3:0 log2 of the transfer limit in 4 KiB pages (7h is 512 KiB).
   * - 04Ch
     - ADM_STATE
     - RO
     - 0
     - 7:0 admin tags held by firmware, 15:8 admin tags with a transfer running, one bit per admin tag.
   * - 080h + 10h x n
     - NS_SIZE_LO(n)
     - RW, kept
     - 0
     - 31:0 size of namespace n in logical blocks, bits 31:0. Namespace n has NSID n + 1, n = 0 to 7.
   * - 084h + 10h x n
     - NS_SIZE_HI(n)
     - RW, kept
     - 0
     - 31:0 size bits 63:32.
   * - 088h + 10h x n
     - NS_FMT(n)
     - RW, kept
     - 0
     - 0 valid, 1 PI first, 3:2 PI type (0 to 3), 4 8 bytes of metadata, 5 4096-byte logical blocks.
   * - 100h + 4h x w
     - MBOX_ENTRY(w)
     - RO
     - 0
     - Word w (0 to 15) of the oldest admin entry, 0 while the mailbox is empty.

Strobed bytes are merged into CPL_TAG, CPL_DW0, CPL_STATUS, XFER_LEN, NS_SIZE_LO and NS_SIZE_HI. XFER_CTRL and
ABORT_ID are written per field by the strobes of their bytes, and IRQ_EN, MDTS and NS_FMT only when byte 0 is
strobed. A write to MBOX_ENTRY answers PSLVERR, and writes to the other read-only registers are ignored.

You handle an admin command as follows. Read MBOX_HEAD and the 16 words of MBOX_ENTRY, and write MBOX_POP. To move
data, write XFER_CTRL and XFER_LEN and then XFER_GO with the value read from EPOCH. The transfer runs against the
command's own PRP or SGL data pointers, and its end appears in XFER_EVT with success or the first error. Finally
write CPL_TAG, CPL_DW0 and CPL_STATUS, and then CPL_GO with the epoch. The completion takes the SQID, CQID and CID
of the command.

A CPL_GO or XFER_GO write is refused, and its OP_STATUS bit set, when its epoch is not the current one or when its
tag is not an admin tag held by firmware. A completion is also refused while a transfer of its tag runs, and a
transfer is refused while another transfer of its tag runs or when its length is outside 1 to 4096. A CPL_GO or
XFER_GO write that is accepted while the previous completion or transfer has not yet been taken by the unit holds
the APB transfer with wait states until it is taken. An ABORT_GO write is refused when its epoch is not the current
one or while an abort is busy. An abort result reports "not aborted" for reasons 1 to 3. With reason 3 the command
is still cancelled but completes with its earlier error. Reason 1 is also given for a command in flight that is not
tracked: one that has not yet passed its entry checks, one whose completion is already queued for posting, and one
fetched while four tracked commands shared its set. At the default size the set is one of 256, bits 7:0 of the CID
XOR bits 15:8 of the CID XOR the SQID with its nibbles swapped.

Each go write also needs a set-up of its own. CPL_GO acts only when CPL_TAG, CPL_DW0 and CPL_STATUS have each been
written since the last clear and since the last accepted CPL_GO. XFER_GO needs XFER_CTRL and XFER_LEN written in the
same way, and ABORT_GO needs ABORT_ID. A write counts when at least one of its byte strobes is set. A go whose
set-up is missing is refused as stale (OP_STATUS bit 0, 1 or 2) once the epoch and tag checks pass. A clear drops
every set-up, so an operation whose registers were written before a clear is never accepted after it, whatever epoch
value it carries. This includes an operation from exactly 256 clears earlier, whose 8-bit epoch matches EPOCH again.
Write the staging registers of every operation, then its go, as in the sequence above.

A write that sets the valid bit of NS_FMT is refused when it gives a PI type without metadata, and in the build
without PI also when it gives metadata. A refused format keeps the old one and sets OP_STATUS bit 6. The checks of
incoming commands read the namespace table and MDTS directly, so change them only while no command uses the
namespace. A clear empties the mailbox, releases every held admin tag, clears OP_STATUS and ABORT_RESULT and
increments EPOCH.

Window 2: submission arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 13 16 9 11 51

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - CTRL
     - RW, kept
     - 0
     - 0 WRR: 0 round robin, 1 weighted round robin with urgent class.
   * - 004h
     - ARB
     - RW, kept
     - 0000_0007h
     - 2:0 AB, 15:8 LPW, 23:16 MPW, 31:24 HPW, as in the NVMe Arbitration feature (weights 0's based,
       AB = 7 for no burst limit).
   * - 008h
     - STATUS
     - RO, W1C
     - 0
     - 0 EVT, a halt event is queued. 1 OVF, an event was lost (write 1 to clear).
   * - 00Ch
     - EVENT
     - RO
     - 0
     - 31 valid, 7:0 SQ id of the oldest halt event.
   * - 010h
     - EVENT_POP
     - WO
     - n/a
     - Any write removes the oldest event.
   * - 014h
     - RESUME
     - WO
     - n/a
     - 7:0 SQ id whose halt is cleared. The SQ fetches the same entries again.
   * - 020h + 4h x i
     - HALT(i)
     - RO
     - 0
     - Bit q mod 32 of word i = q / 32 is set while SQ q is halted, i = 0 to 4.
   * - 400h + 4h x q
     - INFLIGHT(q)
     - RO
     - 0
     - 9:0 entries of SQ q fetched and not yet completed, q = 0 to 128.

A write to EVENT, HALT or INFLIGHT answers PSLVERR. CTRL acts only when byte 0 is strobed, ARB is written per byte,
and the OVF clear ignores the strobes. An SQ is halted when a read of its entries returns an error response. Its
id is queued as an event (four deep), and the window interrupt level is high while an event is queued or OVF is
set. Read INFLIGHT to know when every command of an SQ has completed before you complete a Delete I/O Submission
Queue command. A clear empties the events and clears OVF, HALT and INFLIGHT.

Window 3: data buffer
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 13 14 9 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - EPOCH
     - RO
     - 0
     - 7:0 enable epoch, incremented by every clear.
   * - 004h
     - SLOT_OP
     - WO
     - n/a
     - 31:24 epoch, 21:20 operation (1 allocate, 2 free), 18:10 owner tag, given to an allocation and checked by a
       free, 6:0 slot to free.
   * - 008h
     - BEAT_OP
     - WO
     - n/a
     - 31:24 epoch, 20 direction (1 staging to slot, 0 slot to staging), 19 metadata row, 13:7 slot,
       6:0 beat (0 to 127) or metadata row (0 or 1).
   * - 00Ch
     - OP_STATUS
     - RO
     - bits 2:0 are 0
     - 0 busy, 1 last command refused, 2 last command refused as stale, 14:8 slot field of the last slot or beat
       command that set busy, replaced by the allocated slot when an allocation succeeds.
   * - 010h
     - CLASS_COUNT
     - RO
     - 0
     - Slots in use: 7:0 read, 15:8 write, 23:16 firmware.
   * - 014h
     - ERR_STATUS
     - RW1C
     - 0
     - 0 back-end SLVERR, 1 port check failed, 2 media unit slot operation refused.
   * - 018h
     - ERR_ENABLE
     - RW, kept
     - 0
     - 2:0 raise the window interrupt level for the matching ERR_STATUS bit.
   * - 01Ch
     - CNT_CTRL
     - WO
     - n/a
     - 0 write 1 to clear the four counters.
   * - 020h
     - BANK_SEL
     - RO
     - 0
     - Data bank selects, summed over all banks.
   * - 024h
     - META_SEL
     - RO
     - 0
     - Metadata RAM selects.
   * - 028h
     - PAYLOAD_WR
     - RO
     - 0
     - Data beats taken from the host side (port 0).
   * - 02Ch
     - PAYLOAD_RD
     - RO
     - 0
     - Data beats sent to the host side (port 1).
   * - 040h + 4h x n
     - STAGE(n)
     - RW, kept
     - undefined
     - Word n (0 to 7) of the 256-bit staging register, bits 32n + 31 to 32n.
   * - 200h + 4h x s
     - SLOT_STATE(s)
     - RO
     - 0
     - Slot s (0 to 127, 0 to 15 at the layout size): 2:0 state (0 FREE, 1 HOST_FILL, 2 MEDIA, 3 READY,
       4 HOST_DRAIN, 5 FW_OWNED), 5:4 class (0 read, 1 write, 2 firmware), 24:16 owner tag. A FREE slot, and a
       slot number past the last slot, reads 0.

Writes to read-only registers are ignored without an error. STAGE is written per strobed byte, and every other
write ignores the strobes. A STAGE write is ignored while OP_STATUS.busy is set, and a slot-to-staging beat command
replaces all eight words when it ends.

A slot or beat command runs while OP_STATUS.busy is set, and a command written during that time is refused. A
command is also refused when its epoch is stale, for an unknown operation, for a beat command on a slot that is not
FW_OWNED, for a metadata row in the build without PI, for an allocation beyond the firmware slots (4, and 2 at the
layout size), and for a free of a slot that is not FW_OWNED by the tag in bits 18:10 or that is past the last slot.
An allocation that finds every slot in use is not refused. It waits, with OP_STATUS.busy set, until a slot is
freed, and read allocations of the media unit wait behind it. As long as two slots stay FREE (one of them can be
set aside for the next host write chunk), an allocation ends within 20 cycles of its SLOT_OP write, whatever the
media unit and the host side do meanwhile. Poll OP_STATUS until busy is clear, and then check bits 1 and 2. A
successful allocation gives its slot in bits 14:8.

Beat commands share the bank ports of the back-end slave with back-end traffic. A beat command ends, and
OP_STATUS.busy reads 0, within 32 cycles of its BEAT_OP write, whatever the back end issues, as long as the back end
takes R beats as they are offered. A slot-to-staging command also waits for the R beats queued ahead of it, so
while the back end holds R back it ends only after those beats are taken.

The counters are 32 bits and wrap. The buffer-activity figure compares BANK_SEL + META_SEL with
PAYLOAD_WR + PAYLOAD_RD, since every payload beat needs one write and one read. A clear frees every slot, clears
OP_STATUS, ERR_STATUS and the counters and increments EPOCH. RAM contents and the staging register are kept.

Window 4: media
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 9 8 59

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - CTX_USE
     - RO
     - 0
     - 7:0 Read contexts open, 15:8 other contexts open.
   * - 004h
     - REQ_COUNT
     - RO
     - 0
     - Requests sent.
   * - 008h
     - STS_COUNT
     - RO
     - 0
     - Statuses taken as a command's, not those counted in STRAY.
   * - 00Ch
     - ERR_COUNT
     - RO
     - 0
     - Statuses taken as a command's with a code other than success.
   * - 010h
     - STRAY
     - RO
     - 0
     - 15:0 statuses dropped as stray (see `Media interface`_), 31:16 fills freed for a tag without a context.
   * - 014h
     - FLAGS
     - RW1C
     - 0
     - 0 stray status or fill, 1 media error.
   * - 018h
     - IRQ_ENABLE
     - RW, kept
     - 0
     - 1:0 raise the window interrupt level for the matching FLAGS bit.
   * - 01Ch
     - OUTSTANDING
     - RO
     - 0
     - Requests sent without a status.
   * - 020h
     - READ_SLOTS
     - RO
     - 0
     - Read slots held by the media unit.

A write to any register other than FLAGS and IRQ_ENABLE answers PSLVERR, and write strobes are ignored. The counters
are 32 bits (STRAY 16 bits each) and wrap. A clear sets the counters and FLAGS to zero.

Window 5: completions
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 13 16 9 11 51

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - STATUS
     - RO, W1C
     - 0
     - 0 EVT, an event is queued. 1 OVF, an event was lost (write 1 to clear).
   * - 004h
     - EVENT
     - RO
     - 0
     - Oldest event: 31 valid, 23:16 SQ id (kind 1), 8 kind (0 write error halt, 1 completion dropped), 7:0 CQ id.
   * - 008h
     - EVENT_POP
     - WO
     - n/a
     - Any write removes the oldest event.
   * - 00Ch
     - RESUME
     - WO
     - n/a
     - 7:0 CQ id whose halt is cleared.
   * - 020h + 4h x i
     - HALT(i)
     - RO
     - 0
     - Bit q mod 32 of word i = q / 32 is set while CQ q is halted, i = 0 to 4.
   * - 400h + 4h x q
     - PENDING(q)
     - RO
     - 0
     - 9:0 completions of CQ q waiting to be written, q = 0 to 128.

A write to EVENT, HALT or PENDING answers PSLVERR, and write strobes are ignored. Events are queued four deep, and the
window interrupt level is high while an event is queued or OVF is set. A clear empties the events and clears OVF,
HALT and PENDING.

A CQ is halted when a completion write to it receives an error response, and its id is queued as an event of kind 0.
The tags of the failed burst are returned although its entries were not written, and bursts of the CQ that were
already granted still complete. The entries reserved by the failed burst stay reserved in the pointer file (PTR_CQ
shows them), and later completions of the CQ stay staged (PENDING counts them). The CC.EN and FLR drains do not wait
for a halted CQ. Their clear discards the staged entries, frees their tags with all others and removes the
reservation with the I/O queues, so the way to recover is a controller reset by the host. If you write RESUME
instead, the staged entries are posted behind the reserved ones, which are never written, so the host cannot use
that CQ afterwards. An event can name a CQ that is no longer halted when a second write failed before you resumed
it.

A completion that names a CQ that has not been created (see the queue operations of window 0) is dropped. Its tag
and SQ count are returned as if its entry had been written, it counts as one posted entry of that CQ for the fetch
limit, and an event of kind 1 names the CQ and the SQ.

Window 6: interrupts
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 13 13 9 8 57

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - COALESCE
     - RW, kept
     - 0
     - 7:0 THR, aggregation threshold in entries, 0's based. 30:16 TIME, aggregation time in ticks of the
       time base (1 µs at the reset prescaler).
   * - 004h
     - MSG_COUNT
     - RO
     - 0
     - MSI-X messages sent since reset, 32 bits, wrapping. Not cleared by a clear.
   * - 010h + 4h x i
     - CD(i)
     - RW, kept
     - 0
     - Bit v mod 32 of word i = v / 32 disables aggregation for vector v, i = 0 to 4. Bits above vector 128
       read 0.
   * - 040h
     - STATUS
     - RO, W1C
     - 0
     - 0 EVT, an event is queued. 1 OVF, an event was lost (write 1 to clear).
   * - 044h
     - EVENT
     - RO
     - 0
     - 31 valid, 7:0 interrupt vector of the oldest event.
   * - 048h
     - EVENT_POP
     - WO
     - n/a
     - Any write removes the oldest event.

A write to MSG_COUNT or EVENT answers PSLVERR. THR is written only when byte 0 is strobed and TIME only when bytes 2
and 3 are both strobed. CD and the event registers ignore the strobes. A THR of 0 signals every completion
burst, as `Interrupts`_ describes. Vector 0 and every vector with its CD bit set are never aggregated.

An interrupt event that names a vector above 128 is not counted and sends no message. Its vector is queued as an
event (four deep), and the window interrupt level is high while an event is queued or OVF is set. Such an event can
only come from a CQ created with a vector above 128, which window 0 refuses. A clear empties the events and clears
OVF.

Window 7: power management
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 14 9 8 61

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 000h
     - PM_STATUS
     - RO
     - 0
     - 0 quiescing (request high, not yet acknowledged), 1 quiesced, 2 draining, 3 reset event pending,
       4 reason controller reset, 5 reason FLR, 10:8 drain state (0 idle, 1 wait, 2 acknowledge, 3 clear,
       4 done, 5 release).
   * - 004h
     - PM_CTRL
     - RW
     - 0
     - 0 QUIESCE, firmware quiesce request.
   * - 008h
     - RESET_ACK
     - WO
     - n/a
     - 0 write 1 to acknowledge the reset event. Ignored outside the acknowledge state.
   * - 00Ch
     - TB_PRESCALE
     - RW
     - 479
     - 15:0 prescaler. The time-base tick is this value + 1 cycles.
   * - 010h
     - TB_NOW
     - RO
     - 0
     - 15:0 time-base tick counter.
   * - 014h
     - UNIT_BUSY
     - RO
     - 0
     - 9:0 busy level of each gated unit.
   * - 018h
     - UNIT_CLK_EN
     - RO
     - 0
     - 9:0 clock-enable request of each gated unit, as on ``pm_clk_en_o``.
   * - 01Ch
     - UNIT_WAKE
     - RO
     - 0
     - 9:0 wake level of each gated unit.

The unit bits of UNIT_BUSY, UNIT_CLK_EN and UNIT_WAKE are in the order of ``pm_clk_en_o``. Writes to read-only
registers are ignored without an error, and strobed bytes are merged into PM_CTRL and TB_PRESCALE.

The firmware quiesce request (PM_CTRL bit 0) acts like ``pm_quiesce_req_i``. During a controller reset or FLR
drain, PM_STATUS bit 3 is set and the window interrupt level is high once every unit is idle. Write 1 to RESET_ACK
to let the clear proceed.

Power management
----------------

Every unit except the register unit and the power unit has its own clock gate, whose enable request is visible on
``pm_clk_en_o``. A request is high while its unit has work or a neighbour offers it a transfer, and falls at most 4
cycles after both end, so every request is low within 32 cycles of the last completion. Every request is also high
in the first cycle of a controller reset or FLR drain (PM_STATUS drain state 1) and in the clear cycle, because a
unit can have work from the drain alone. The request of kh_irq is also high while a pending bit is set for a vector
whose own mask bit is clear and the function is open (``msix_enable_i`` high and ``msix_func_mask_i`` low). Pending bits held by a mask never keep a request high. ``dft_test_en_i`` forces every
gate open. It also forces every request high from the cycle after it rises, so ``pm_clk_en_o`` and UNIT_CLK_EN read
3FFh while it is high, and the requests follow their units again from the cycle after it falls.

A quiesce request stops fetching, waits until every command that hardware owns has completed and every unit is idle,
and then raises ``pm_quiesce_ack_o``. Admin commands held by firmware, such as an outstanding Asynchronous Event
Request, do not hold it off. Doorbells are still recorded while quiesced, and fetching resumes when the request
falls.

Requests that meet
------------------

=============================================================== ==============================================
Requests                                                        Outcome
=============================================================== ==============================================
two BAR0 writes to one register                                 applied in order of acceptance, last wins
BAR0 read and write to one register, not ordered by a B         order free
BAR0 read and write bursts waiting together                     served in turn, one burst each
BAR0 write beat accepted and not yet applied at a CC.EN clear   applied after the clear
BAR0 write beat accepted and not yet applied at an FLR clear    discarded, its burst still gets an OKAY B
MSI-X table write or read in flight at a CC.EN clear            write kept, read returns the table's data
MSI-X table write or read in flight at an FLR clear             table cleared, a waiting read returns zero
SQ tail doorbell while that SQ is being fetched                 the new tail is used by the next fetch
SQ tail doorbell written before CSTS.RDY rises                  recorded, and its entries are fetched at the
                                                                latest after the next SQ tail doorbell (the
                                                                host must wait for CSTS.RDY)
SQ delete while a fetch of that SQ waits for read data          the fetch ends normally, its head write lands
                                                                on the deleted SQ and its entries run as
                                                                commands of the SQ
SQ create while a fetch of that SQ waits for its last R beat    the fetch is dropped: it writes no head, its
                                                                entries are not handed on and leave INFLIGHT,
                                                                an error response on it halts nothing, and the
                                                                new queue is fetched from head 0 once it ends
SQ create and the last R beat of a fetch of that SQ together    order free: the fetch is dropped, or its
                                                                entries run as commands of the SQ on the CQ
                                                                they were fetched for, and the new queue
                                                                starts at head 0 either way
admin and I/O fetches complete together                         the admin entries are handed on first
CQ head doorbell while entries of that CQ are being posted      room is judged against the reserved tail
doorbell and a firmware read of PTR_SQ or PTR_CQ of its queue   the read shows the doorbell's pointer from the
                                                                fourth cycle after its W handshake, and the
                                                                pointer before it in earlier cycles
two commands writing one host address                           order free
two commands reading one host address                           both read it, order free
a command's data and its completion entry                       the entry is written after the data's B
completions of different CQs                                    order free
completions of one CQ                                           in order of slot reservation
an MSI-X message and the entries it reports                     the message follows their B responses
back-end accesses to two slots                                  independent
back-end access and host-side access to one slot                cannot meet: a slot belongs to one side at a time
firmware staging access and a port access to one bank           both complete, order free
firmware transfer into a slot and its XFER_EVT                  XFER_EVT follows the last beat's write into the
                                                                slot; a slot that is not FW_OWNED by the
                                                                transfer's tag gives 0h/06h Internal Error
abort of a command that completes at the same time              either aborted or not aborted, never another tag
Delete I/O CQ and a completion for that CQ                      cannot meet: the delete is refused while an SQ
                                                                of the CQ exists
CQ write error and later completions of that CQ                 staged until RESUME or discarded by the clear
=============================================================== ==============================================
