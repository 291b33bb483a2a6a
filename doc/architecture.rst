Khanka-NVMe design
==================

Khanka-NVMe takes NVMe commands from host submission queues, moves their data between host memory and a banked data
buffer, hands 4 KiB buffer slots to the flash back end, and posts completions and MSI-X interrupts. It runs 128 I/O
queue pairs and the admin pair, holds 512 commands in flight, and moves 32 bytes per cycle in each direction at
480 MHz. Admin commands are fetched in hardware and passed to firmware through a mailbox.

The block is built from twelve units and a small common library. Every unit except kh_regs and kh_pm sits behind its
own clock gate, and its clock runs only while it has work or a neighbour offers it a transfer.

.. code-block:: text

    BAR0 AXI4 slave ──► kh_regs ◄── APB4
                          │ doorbells, pointer file, firmware windows
                          ▼
             kh_sqarb ──► kh_cmdctx ──────────► kh_media ◄──► media request and status
                │            │   ▲                 ▲    │
                │            ▼   │ events          │    ▼
                │        kh_ptrwalk             kh_buf ◄──► buffer AXI4 slave
                │          │      │                ▲    │
    host AXI4 ◄─┼◄── kh_dmard ───┼──► kh_pi ───────┘    │
    master      │◄── kh_dmawr ◄──┴─── kh_pi ◄───────────┘
                │◄── kh_cpl ──► kh_irq ──► MSI-X message port
                kh_pm: clock enables, time base, quiesce, drain and clear

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - Unit
     - Function
     - Main storage
   * - kh_regs
     - BAR0 slave, doorbells and their checks, queue pointer file, enable and shutdown sequencing, APB slave and
       firmware window decode
     - pointer file in flops
   * - kh_sqarb
     - submission queue arbitration (round robin, or weighted round robin with an urgent class), entry fetch, per-SQ
       and per-CQ counts
     - fetch buffer (8 KiB)
   * - kh_cmdctx
     - entry checks, tag pool, command context, CID table, abort, dispatch and retire, admin mailbox
     - context RAM, CID table
   * - kh_ptrwalk
     - four PRP and SGL walkers that turn data pointers into host segments
     - per-walker entry buffers
   * - kh_dmard
     - host-to-buffer bursts with 64 tags, reorder by tag, realignment into a dense stream
     - reorder RAM (32 KiB in four banks)
   * - kh_dmawr
     - buffer-to-host realignment and bursts, write-response tracking per command
     - burst table, command trackers
   * - kh_buf
     - 32 single-port banks behind four ports, slot allocator and owner table, metadata RAM, back-end slave
     - 512 KiB data, 8 KiB metadata
   * - kh_pi
     - protection information insert, strip and check in both directions
     - none
   * - kh_media
     - chunking, media requests and status, slot handoff
     - chunk state, slot order links
   * - kh_cpl
     - completion staging and posting with phase tags, merging, tag return
     - staging RAM, per-CQ lists
   * - kh_irq
     - MSI-X table and pending bits, interrupt aggregation
     - vector table
   * - kh_pm
     - clock-enable requests, time base, quiesce, drain and clear
     - none

The common library in rtl/common holds the FIFO, skid buffer, round-robin arbiter, single-port RAM wrapper
(kh_sram_sp), clock gate, reset synchronizer, the host AXI read and write multiplexers, and kh_fw_window, the
firmware-window answer and event queue that kh_sqarb, kh_cpl and kh_irq share.

Configuration
-------------

Every module takes the configuration struct ``kh_cfg_t`` from ``kh_pkg``. Two builds ship from the same sources:
the default build, and the lean build in which ``pi_en`` and ``sgl_en`` are both 0, so no PI or SGL logic is
generated. You select the lean build by defining ``KH_LEAN_BUILD`` when you compile the package.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Meaning
   * - num_queues
     - 129
     - queues, qid 0 is the admin pair
   * - num_tags, admin_tags
     - 512, 8
     - commands in flight, and the tags kept for admin commands
   * - fetch_slots, fetch_max
     - 16, 8
     - fetches outstanding (one kept for admin), entries per fetch
   * - walkers
     - 4
     - PRP and SGL walkers
   * - rd_tags, rd_tags_per_walker
     - 64, 2
     - host read bursts in flight, and the tags kept per walker
   * - wr_bursts
     - 64
     - host write bursts in flight
   * - banks, bank_rows, slots
     - 32, 512, 128
     - buffer banks of 256 bits, rows per bank, 4 KiB slots
   * - rd_slot_cap, wr_slot_cap, fw_slot_cap, walker_reserve
     - 96, 96, 4, 8
     - slot class caps and the read slots kept for commands holding a walker
   * - rd_lookahead
     - 8
     - chunks in flight per Read
   * - vectors, namespaces
     - 129, 8
     - MSI-X vectors and namespaces
   * - mdts_default
     - 7
     - reset value of the MDTS register (log2 of 4 KiB pages, so 512 KiB)
   * - cpl_merge, port_queue
     - 8, 4
     - completion entries per burst, buffer port request queue depth
   * - pi_en, sgl_en
     - 1, 1
     - PI and SGL logic generated

Command flow
------------

A doorbell write updates the pointer file in kh_regs and wakes kh_sqarb alone. kh_sqarb arbitrates among non-empty SQs
on a registered request vector, fetches up to eight entries in one read, and hands them to kh_cmdctx in queue order.
The fetch-in-flight bit of an SQ is set by its grant and masks the SQ in the next cycle. An I/O fetch is limited to the
free entries of the SQ's CQ, less the commands already fetched for that CQ and not yet posted, so one full CQ cannot
take every tag.

kh_cmdctx checks each entry, gives it a tag and a context, and dispatches it. Every I/O command gets a media job. A
Write gets its walker job once kh_media has taken the media job, and a Read when its first chunk is in the buffer.
Flush and Write Zeroes get a media job only, and Dataset Management reads its range list into one slot like a Write.
Jobs wait by tag in kh_cmdctx until kh_media has a context of their kind or a walker is free, and leave in fetch order
within their kind (Read media jobs, other media jobs, ready walker jobs), so a command that waits never holds back the
entries behind it, and the order that kh_sqarb chose is kept. A command
retires when its host phase and its media phase have both reported done. The first error wins, and an error or an
abort sets the tag's cancel bit, which stops every issue point for that tag while everything already issued finishes.

Data moves in chunks of 4 KiB of buffer data, each held in one slot. On a Write, kh_ptrwalk turns the data pointers
into host segments, kh_dmard reads them in bursts of up to 512 bytes and reorders the responses, kh_pi splits off or
generates the protection information, and port 0 of kh_buf fills a slot and hands it to kh_media, which sends the
media request. On a Read, kh_media requests chunk 0 as soon as it takes the job, and up to 8 chunks ahead once the
command holds a walker. The back end fills their slots, and kh_media gives the ready chunks to the command's walker in
order. kh_dmawr then reads each slot through port 1 and kh_pi, and writes the data to
the host.

kh_cpl stages each completion by tag, serves the CQs that have entries and room in turn, and writes up to eight
consecutive entries of one CQ in one burst. The tag returns to the pool on the burst's B response. kh_irq counts
entries per vector and sends MSI-X messages by threshold or time.

Power and resets
----------------

kh_pm raises a unit's clock-enable request while the unit is busy or offered a transfer, and drops it 4 cycles after
both end. A cancel is a per-tag level, not a transfer, so kh_media is also woken while a cancelled command waits for
its media phase, because it reads the cancel bits only while its clock runs. It also counts the chunks that it has
delivered until port 1 of kh_buf takes them, so it stays busy while that count is not zero. The function mask and MSI-X enable are levels as
well, so kh_irq is woken while a pending bit of a vector that its own mask bit does not hold meets an open function.
The top level masks every ready output of a gated unit with its enable, so that no transfer is accepted on
an edge the unit does not receive. A controller reset or FLR drains every issued transfer, waits for firmware's
acknowledge and then clears the units with a one-cycle synchronous clear.

Unit documents
--------------

Each unit has its own page in doc/units with its pipeline, storage, flow control, error and reset behaviour and its
firmware registers. doc/interface.rst specifies the ports and registers, doc/verification.rst the test plan, and
doc/known_issues.rst lists every known issue, missed target and feature not yet built.
