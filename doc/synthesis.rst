Synthesis and timing
====================

The design is synthesized for the ASAP7 PDK with the stock OpenROAD flow and
timed with OpenSTA at one clock, ``clk_i`` at 480 MHz (2.083 ns). One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/kh_nvme.sdc``) serve the whole design and every unit. The top and the
build are picked by variables, so a unit is synthesized on its own simply by
naming it as the top.

Running synthesis
-----------------

You need the OpenROAD flow scripts in ``FLOW_HOME``, with Yosys (and its
``read_slang`` frontend) and ``sta`` on your ``PATH``. Run::

    make synth SYNTH_JOBS=4 NUM_CORES=1
    make synth SYNTH_TOPS='kh_irq kh_buf'
    make synth KH_BUILD=lean SYNTH_JOBS=4 NUM_CORES=1

``make synth`` synthesizes and times the whole design, ``kh_nvme``, in the
default build. Because a flat run of the whole design does not finish in
reasonable time, each of the twelve units is synthesized by the flow as its
own top, ``SYNTH_JOBS`` at a time (one unless you set it). The top level is
then mapped with every unit left as a black box (``syn/glue.tcl``), and
OpenSTA links the glue and the twelve unit netlists into one ``kh_nvme`` and
times it in a single run at the slow corner (``syn/stitch_report.tcl``). That
run sees the clock gates of the top, every path between units and every path
inside them, so its figures are the ones that count. The figures of a unit on
its own depend on the port budget below and are only an estimate.

``SYNTH_TOPS`` names one or more tops to synthesize and time alone, and
``KH_BUILD=lean`` selects the lean build (``-DKH_LEAN_BUILD``).
``KH_FLAT=1`` synthesizes ``kh_nvme`` flat through the flow instead.
``SYNTH_REUSE=1`` skips the unit runs and stitches the unit netlists already
in the build folder, for example after you have run one unit again; the
stitched summary then warns about every unit synthesized from other RTL. The
flow uses ``NUM_CORES`` cores per top, two unless you set it.

``syn/synth.sh`` first copies ``rtl/`` once, so that edits made during a long
run do not reach it, and prints a digest of that copy. It fails if the flow
fails for any top, if a netlist or the Yosys statistics are missing, if a
line of a summary is missing, if any register of the stitched design is
not clocked by ``clk``, or if the reset bypass of ``kh_nvme`` or
``kh_rst_sync`` does not have the structure described under "Reset bypass".

Every top gets its own folder, ``build/synth/<top>_<build>/`` (below
``BUILD_DIR``):

=======================  ====================================================
File                     Contents
=======================  ====================================================
``rtl/``                 the copy of the RTL that was synthesized
``flow.log``             output of the flow
``results/.../base/``    ``1_2_yosys.v`` (the netlist) and ``1_synth.odb``
``reports/.../base/``    Yosys statistics (``synth_stat.txt``)
``summary.txt``          the figures that ``make synth`` prints
``timing_paths.txt``     the ten worst setup paths in full, and five hold
                         paths
``sta.log``              output of OpenSTA
=======================  ====================================================

The whole-design folder, ``build/synth/kh_nvme_<build>/``, holds instead:

=======================  ====================================================
File                     Contents
=======================  ====================================================
``glue.v``               the top level mapped with the units as black boxes
``glue_stat.txt``        Yosys statistics of the glue
``glue.log``             output of Yosys for the glue
``units.txt``            cells, flops, macros, area, time, mapping and RTL
                         digest of every unit
``summary.txt``          the whole-design figures
``timing_paths.txt``     the ten worst setup paths in full, the ten worst
                         between flops, and five hold paths
``sta.log``              output of OpenSTA
=======================  ====================================================

The summary gives the cell, flop, clock-gate and macro counts, the area from
the Yosys statistics (macros included, and also shown apart), the worst and
total negative setup slack at the slow corner, the number of failing
endpoints and the ten worst endpoints with their start points.

Synthesis in the flow maps with the ABC speed script, which repeats its
optimization five times. On a busy machine this is the slowest step by far.
For a quick look, you can map with the area script instead
(``ABC_AREA=1 make synth ...``). The summary then says so, and its slack is
lower than the speed script would give.

Timing before placement
~~~~~~~~~~~~~~~~~~~~~~~

The netlist is timed with the slow-corner (WC) libraries and the SDC, with
ideal clocks and no wire parasitics. Only data pins are timed: recovery and
removal checks are switched off, because the reset network is not buffered
until placement. High-fanout nets are not buffered either, so a path through
a wide enable or select net looks slower than it will after placement.
Treat the figures as an early estimate that points at deep logic, not as
sign-off.

Reset bypass
~~~~~~~~~~~~

In scan mode (``dft_test_en_i`` high) the tester drives the block reset
straight from ``rst_ni``. ``kh_rst_sync`` forms its output as
``sync_q[1] | (test_en_i & rst_ni)``. Under ``SYNTHESIS`` the AND and the OR
are instantiated ASAP7 cells (``AND2x2_ASAP7_75t_R`` and
``OR2x2_ASAP7_75t_R``) with the ``keep`` attribute, and ``syn/kh_nvme.sdc``
marks them ``dont_touch`` when OpenROAD reads it, so neither Yosys nor the
resizer can restructure them. Simulation uses an RTL model of the same
function. Once the synchronizer has released, its flop holds the OR high
whatever the test enable does, so ``dft_test_en_i`` can change while
``rst_ni`` is high without a pulse on the block reset. A multiplexer in its
place maps to ``AO21`` and ``NOR2`` cells, which have a static-1 hazard when
the test enable falls.

``syn/rst_bypass.tcl`` checks this structure on the netlist in ``make
synth``, on ``rst_no`` for the top ``kh_rst_sync`` and on ``rst_n`` for
``kh_nvme``, flat or stitched. The run fails unless all of these hold:

* the net has one driver, an ``OR2`` cell, with buffers allowed in between;
* one OR input comes, through buffers and inverters only, from a flop that is
  reset by ``rst_ni`` and loaded from another flop reset by ``rst_ni``;
* the other OR input is an ``AND2`` cell whose inputs are ``rst_ni`` and the
  test enable port, through buffers only.

The summary names the cells on its ``reset bypass`` line. ``make synth
SYNTH_TOPS=kh_rst_sync`` runs the check alone in a few seconds.

Running place and route
-----------------------

Run one top at a time::

    make pnr PNR_TOP=kh_pm
    make pnr PNR_TOP=kh_irq KH_BUILD=small NUM_CORES=2
    make synth KH_BUILD=small SYNTH_JOBS=3 NUM_CORES=1
    make pnr PNR_TOP=kh_nvme KH_BUILD=small PNR_FROM_SYNTH=1 NUM_CORES=2

``syn/pnr.sh`` copies ``rtl/`` into ``build/synth/pnr_<top>_<build>/`` and
runs the flow to its ``finish`` step. With ``PNR_FROM_SYNTH=1`` it gives the
flow the stitched netlist of ``make synth`` (the glue and the twelve unit
netlists of the same build, in the same build folder) in place of the flow's
own synthesis, because a flat synthesis of kh_nvme in the flow's Yosys step
did not finish in hours. ``summary.txt`` then names the RTL digest of that
netlist. This mode has not been run to the end, because the whole design is
too large for the flow at either size (see "Layout size"). It then counts the router's DRC
violations and times the routed design at both corners (WC and BC) on the
extracted parasitics, with propagated clocks. ``summary.txt`` and
``timing_paths.txt`` in that folder hold the figures, and ``flow.log`` the
output of the flow.

The target fails in any of these cases:

* a timing exception in ``syn/kh_nvme.sdc`` has no comment above it;
* the flow fails (it stops by itself on an unrouted net);
* the router's DRC report (``5_route_drc.rpt``) or its router log is missing,
  or the two disagree on the number of violations;
* there is any router DRC violation;
* the final metrics of the flow (``6_report.json``) lack the cell count, the
  areas or the utilization;
* a signal port of the routed design has no minimum or no maximum input or
  output delay in the final constraints;
* setup or hold slack is negative at either corner, or a slack line is
  missing.

Layout size
~~~~~~~~~~~

The requirement allows a reduced size, or a layout unit by unit, because
the full design is far past 40,000 cells (1,110,736 cells in the stitched
run, see "Results") and about 30,000 cells route in an hour on the
project's machines, with about 18 GB of memory for 60,000 cells. The layout
size below is still 416,842 cells when stitched, because the data path
keeps its 256-bit width and the buffer its 32 banks, so the whole design at
that size is beyond what the flow can place and route on such a machine.
The layouts are therefore made unit by unit: a unit at the layout size
when it is below about 30,000 cells there, and kh_pm at the full size. ``KH_BUILD=small`` defines ``KH_SMALL_BUILD``, which selects
``KhCfgSmall`` in ``rtl/kh_pkg.sv``. It is the same RTL, the same
configuration file and the same SDC as the full design, with the
configuration below. PI and SGL are kept.

===================================  ==========  ==========
Field                                Full size   Layout size
===================================  ==========  ==========
queues (``num_queues``)              129         5
tags (``num_tags``)                  512         32
fetch slots (``fetch_slots``)        16          4
read tags (``rd_tags``)              64          8
write bursts (``wr_bursts``)         64          8
banks (``banks``)                    32          8
rows per bank (``bank_rows``)        512         256
buffer slots (``slots``)             128         16
read and write slot caps             96 and 96   12 and 12
firmware slots, walker reserve       4 and 8     2 and 4
read look-ahead (``rd_lookahead``)   8           2
MSI-X vectors (``vectors``)          129         5
namespaces (``namespaces``)          8           2
walkers, admin tags, ``fetch_max``   4, 8, 8     4, 8, 8
===================================  ==========  ==========

The slot count follows from the banks and rows, and the slot caps and the
walker reserve from the slot count (``kh_buffer_cfg``, see
doc/units/kh_buf.rst). The layout-size buffer is 8 banks of one
``fakeram7_256x256`` each and a 32-row metadata RAM (one
``fakeram7_64x256``), 9 macros against 65 at the full size. At either size
the crossbar adds 24 ``fakeregfile_32x46`` tiles for its write data and
read returns. The walker count,
the admin tags and ``fetch_max`` keep their full values, and kh_ptrwalk keeps
8 rows of list data per walker at any size.

``make synth SYNTH_TOPS=kh_buf KH_BUILD=small NUM_CORES=1`` (ABC speed
script) gives kh_buf at the layout size as follows. The first column is the
RTL before the tables moved into RAMs, the second the RTL with its tables in
RAMs (digest ``cb1520afbbb0``), and the third this RTL (digest
``dc5fe8243868``), in which the write data and the read returns of the
crossbar sit in register files (see "Data path of kh_buf" under Results).

==================  ================  ================  ================
Figure              Before tables     Tables in RAMs    This RTL
==================  ================  ================  ================
cells               130,598           63,252            35,761
flops               not recorded      9,283             3,584
macros              33                9                 33
area (um2)          not recorded      31,570            29,667
area of macros      not recorded      23,532            25,510
worst setup slack   -150.1 ps         -46.7 ps          64.3 ps
==================  ================  ================  ================

The worst path of the first two runs was ``clr_i`` to ``slot_req_ready_o``,
through the allocator's arbitration. The ready of a set-ready or free now
comes from a flop and that of an allocation from the offered operation code,
so the path is ``clr_i`` through one gate (71.4 ps of slack). The worst path
of this RTL is ``clr_i`` to a ready of the back-end slave, and every path
meets the clock. kh_buf stays above about 30,000 cells because of its
256-bit data path, which register files cannot take: the 2-to-1 write data
select in front of each of the 9 RAMs and the 9-to-1 return select of each
of the two read ports (about 2,300 multiplexers and 8,700 AND and OR terms
by count, most of the 12,185 generic cells of the crossbar's own logic in
the hierarchical run), the 2-entry output FIFOs of
the return queues and the 256-bit staging register of the firmware window.
At the full size kh_buf gives 106,123 cells and 4,666 flops in the stitched
run of commit f5555e8 ("Whole design at the full size").

The layout size is linted with ``make lint KH_BUILD=small``. The package's
field widths (``QidW``, ``TagW``, ``SlotW``) still cover the full size, so
at the layout size a field indexes a smaller table with its upper bits
unused. ``rtl/lint/verilator_small.vlt`` waives exactly those messages (an
index or an ``addr_i`` or ``gnt_idx_o`` connection wider than the table, and
the unused upper bits), and slang's ``port-width-trunc`` is switched off, in
this build only. These sites have not been reviewed one by one.

The top-level harness runs at the layout size when it is built with
``KH_SMALL_BUILD``. The only change it needs is the namespace count, which
sets how many namespace formats the firmware model writes and which
namespace IDs the reference model accepts. ``make test`` runs these tests at
that size:

==============================  ============================================
Test                            What it adds at the layout size
==============================  ============================================
``top_io_basic_small``          ``io_basic`` with seed 1
``top_io_basic_small_seed2``    ``io_basic`` with seed 2
``top_cover_resets_small``      ``rst_ni``, FLR and CC.EN to 0 in each phase
                                of a command
``top_abort_small``             an Abort at six points of a Read's life
``top_pi_small``                PI on 512+8 and 4096+8 formats, PRACT 0
                                and 1, and a bad guard on a Write
``top_sgl_small``               SGL data blocks, bit buckets and chained
                                segments
``top_mixed_small``             Reads and Writes of 512-byte and 4 KiB
                                blocks on four queues at depth 16, with
                                every I/O tag held and all 16 slots in use
==============================  ============================================

Gate-level checks
-----------------

Run::

    make gates KH_BUILD=small
    make gates GATES_CHECKS=reset
    make gates GATES_DIR=build/synth/kh_nvme_default

``dv/gates/run_gates.sh`` takes the netlist of ``kh_nvme`` from
``build/synth/kh_nvme_<build>/`` (the stitched netlist of ``make synth``,
``glue.v`` with the twelve units' ``1_2_yosys.v``, or the flat netlist of
``KH_FLAT=1``) or else from the synthesis step of ``make pnr``
(``build/synth/pnr_kh_nvme_<build>/``). ``GATES_DIR`` names another folder.
The fakeram7 macros have no simulation models in the PDK, so the netlist is
simulated with the project's own models in
``dv/unit/common/fakeram7_models.sv``, which also serve the unit test of
``kh_sram_sp``.

It runs two checks, both by default, or those named in ``GATES_CHECKS``:

``reset``
    Icarus Verilog runs ``dv/gates/tb_gates_reset.sv`` with every input idle,
    on the PDK's Verilog models of the ASAP7 cells (the RVT AO, OA, INVBUF,
    SIMPLE and SEQ files in ``platforms/asap7/verilog/stdcell`` of the flow,
    read in place and never copied). The netlist starts from unknown values
    and runs 8 cycles with ``rst_ni`` high, then 16 cycles in reset and 2,000
    cycles after it. Every control output (each valid, ready, interrupt,
    acknowledge and done, ``apb_pready_o``, ``apb_pslverr_o`` and
    ``pm_clk_en_o``) must be 0 or 1 at the end of the reset and in every
    cycle from the 8th after it. The largest number of unknown payload bits
    (data, addresses, IDs, ``last`` and responses) is printed, but it does
    not fail the check.
``test``
    Verilator builds the C++ top-level harness of ``dv/top`` around the
    netlist, with ``KH_GATES`` defined, and runs ``io_basic`` with seed 1
    (``GATES_TEST`` and ``GATES_SEED`` name others). At the layout size the
    harness is built with ``KH_SMALL_BUILD``, as ``top_io_basic_small`` is.

The test uses cell models that Yosys builds from the Liberty files that
synthesis maps to (the RVT AO, OA, INVBUF, SIMPLE and SEQ libraries of the
slow corner). ``read_liberty`` without ``-lib`` turns each cell into a module
with its logic: the ``function`` of every combinational output, the ``ff``
groups of the flops (with the asynchronous set and reset of
``DFFASRHQNx1_ASAP7_75t_R``) and the ``latch`` groups, and the tie cells as
constants. ``write_verilog`` then writes them to ``cells.v`` in the output
folder. The clock gates of the PDK are described by a state table, which
Yosys does not read, so ``read_liberty -ignore_miss_func`` leaves them out.
The one that the design uses, ``ICGx1_ASAP7_75t_R``, is modelled by hand in
``dv/gates/asap7_clock_gate.sv`` as a latch that holds ``ENA | SE`` while
``CLK`` is high, and an AND of the clock with the latch. A cell of the netlist
without a model stops the Verilator build, and the test fails.

The PDK's own Verilog models build their flops from primitive tables, with
timing checks that drive the delayed data and clock. Icarus takes them, so
the reset check uses them. Verilator 5.052 accepted the two flops that were
tried in a small testbench (``DFFHQNx1_ASAP7_75t_R`` and
``DFFASRHQNx1_ASAP7_75t_R``), but the PDK's models have not been tried on a
whole netlist in Verilator, where each flop would bring two table primitives
and a notifier.

The Yosys models were compared with the PDK's models in Icarus. The 72 cell types of the layout-size netlist
other than the clock gate were driven from one random stream for 20,000
steps, and no output differed wherever the PDK's model gave a known value,
except that the Yosys model of ``DFFASRHQNx1_ASAP7_75t_R`` stays unknown at
the start of the simulation until its first input change (14 steps). The
Yosys latch models behave the same way in Icarus, which is a further reason
for the reset check to keep the PDK's models. The hand-written clock gate matched
``ICGx1_ASAP7_75t_R`` of the PDK in every one of 4,000 random steps. The
netlist of ``kh_pm`` (``make synth SYNTH_TOPS=kh_pm KH_BUILD=small``, 686
cells) gave the same outputs in every cycle with the PDK's models and with
the Yosys models in Icarus, from unknown state through reset and 3,000
cycles of random inputs, and the same outputs again in Verilator in every
cycle after reset. These comparisons were made with probes that are not
part of ``make gates``, which does not repeat them.

Verilator converts the netlist with the cell modules and inlines every
cell. Before that, the script renames the cells of the netlist in groups:
the first ``GATES_GROUP`` instances of a cell type (1,000 unless set) get
the type with the suffix ``_0`` (``AO21x1_ASAP7_75t_R_0``), the next ones
``_1``, and so on over the glue and all twelve units, and one copy of the
cell model is written under each of these names. The clock gate keeps its
name. This is done because the time of the inlining step of Verilator 5.052
grows much faster than the number of instances of one module, counted over
the whole design. One, two, four and eight copies of the kh_irq netlist
(8,609 cells each) under one top, sharing the cell models, took 0.6 s,
4.2 s, 9.9 s and 108.9 s in that step. With cell names of their own, the
eight copies took 4.4 s there, and the whole conversion 70.3 s instead of
177.3 s, with a peak of 1.5 GB in both cases. Names per unit were not
enough for the whole netlist, whose larger units hold over 60,000 cells
each. A build with them was still in the inlining step after 3.5 minutes of
CPU time, while the groups of 1,000 took that step down to 40.5 s (see
"Gate-level runs").
These runs were made on a loaded machine, so the times are rough. The cells
are not flattened by Yosys instead, because the flat netlist needs about
twice the memory in Verilator: the same eight copies took 113.5 s and
3.0 GB, and the netlist of ``kh_buf`` (63,252 cells) 228 s and 2.7 GB
against 133 s and 1.3 GB with the cells as modules. At the layout size the
conversion needs about 9 GB of memory, so leave that much free beside the
other jobs of the machine. The C++ is compiled one file at a time
(``--output-groups 0``, ``KH_BUILD_JOBS`` compiler jobs, at most ``-O1``) to
bound the memory of each compiler process. The conversion writes its
statistics (``--stats``) to ``Vkh_nvme__stats.txt`` in the build folder,
with the time and memory of every stage. Each of the two steps prints its
wall time and the peak resident memory of its largest process. A step is
stopped, and the test fails, if the machine's available memory falls under
``GATES_MIN_MEMORY`` GB.

A netlist keeps no internal signals, so under ``KH_GATES`` the harness has
no probes. The tests that measure idle causes or doorbell delays from
``kh_nvme``'s probe signals therefore fail. ``io_basic`` does not use them,
and it checks every data byte and every completion against the
transaction-level model as it does on the RTL.

A check fails if a tool, a Liberty file or a cell model that it needs, the
fakeram7 models or the netlist is missing, if the netlist does not compile,
if a step runs past its time-out, or if the simulation does not end with
``TEST PASSED``. A tool that only the test needs fails the test alone. The
script prints the RTL digest that each part of the netlist was synthesized
from (``unknown`` for a part whose ``make synth`` summary is missing), and
it writes its output to ``build/gates/<build>/`` under ``BUILD_DIR``, so the
netlist folder can belong to another build. These variables change a run:

========================  ===================================================
Variable                  Use
========================  ===================================================
``GATES_DIR``             folder of the netlist, ``glue.v`` or a flow result
``GATES_CHECKS``          ``reset``, ``test`` or both
``GATES_TEST``            top-level test, ``io_basic`` unless set
``GATES_SEED``            seed of the test, 1 unless set
``GATES_BUILD_TIMEOUT``   time-out of each build step, 14,400 s unless set
``GATES_MIN_MEMORY``      available memory in GB under which a build step
                          is stopped, 3 unless set
``GATES_GROUP``           instances of a cell type per renamed model,
                          1,000 unless set
``GATES_RESET_TIMEOUT``   time-out of the reset check, 3,600 s unless set
``GATES_TEST_TIMEOUT``    time-out of the test, 3,600 s unless set
``GATES_PROGRESS``        cycles between the test's progress lines (10,000)
``GATES_REPORT``          seconds between the script's progress lines (300)
``KH_BUILD_JOBS``         compiler jobs of the test's build, 2 unless set
========================  ===================================================

Flow configuration
------------------

==========================  ================================================
Variable                    Value
==========================  ================================================
``DESIGN_TOP``              top module, ``kh_nvme`` unless set
``KH_BUILD``                ``default``, ``lean`` or ``small`` (the layout
                            size)
``VERILOG_FILES``           the files of ``rtl/kh_nvme.f``, expanded by
                            ``syn/flist.sh``
``VERILOG_DEFINES``         ``-DSYNTHESIS``, and ``-DKH_LEAN_BUILD`` in the
                            lean build or ``-DKH_SMALL_BUILD`` at the layout
                            size
``SYNTH_HDL_FRONTEND``      ``slang``
``SYNTH_ARGS``              ``-noabc``, so that adders are not turned into
                            ripple chains before mapping
``ADDER_MAP_FILE``          empty
``ADDITIONAL_LEFS``,        the six fakeram7 macros that ``kh_sram_sp`` can
``ADDITIONAL_LIBS``         pick (256x256, 64x256, 2048x39, 256x32, 256x34
                            and 128x64)
``CORNER``, ``CORNERS``     ``WC``, and ``WC BC`` with
                            ``WC_LIB_FILES`` and ``BC_LIB_FILES`` set to the
                            NLDM libraries plus the macros
``MACRO_PLACE_HALO``        ``2 2``
``GDS_ALLOW_EMPTY``         ``fake.*``, because the macros have no layout
``CORE_UTILIZATION``        40 (a starting point for ``make pnr``)
``PLACE_DENSITY``           0.55
==========================  ================================================

RAMs and clock gates reach the netlist through their wrappers. Under
``SYNTHESIS``, ``kh_sram_sp`` places an array of more than 4,096 bits in
fakeram7 macros and keeps smaller ones in flops, and ``kh_clk_gate``
instantiates ``ICGx1_ASAP7_75t_R``. The platform lists ICG cells as
``dont_use``, which keeps Yosys and the resizer from inserting them. The
instantiated cells are still present after the first Yosys step of the
whole design, but because that run did not finish, no final netlist with
them has been checked yet.

Constraints
-----------

=============================  ==============================================
Constraint                     Value
=============================  ==============================================
clock                          ``clk`` on ``clk_i``, 2083 ps
input and output delay,        50% of the period (1041.5 ps) on a unit port,
maximum                        unless the table below gives another figure,
                               and 40% (833.2 ps) on a port of ``kh_nvme``
input and output delay,        0 ps on every port
minimum
port delay reference           the clock pin of the design's first flop by
                               name (``-reference_pin``)
input drive                    ``BUFx2_ASAP7_75t_R``
output load                    4 fF
clock uncertainty              none
=============================  ==============================================

A unit that is laid out alone is timed against its port budgets, so the
budgets are chosen so that units which pass alone also pass together. Where
an output of one unit drives an input of another, the maximum output delay
of the driver and the maximum input delay of the receiver add up to at least
the period. A path from a flop of the driver to a flop of the receiver then
takes no more than the period if both units meet their budgets. This holds
along a chain through several units too, because a path from an input to an
output of a unit is timed against both of its port delays. Most interfaces
split the period evenly. Where a unit has a path from an input straight to an
output, an even split would leave that path no time, so its input takes a
short delay and the port that drives it a long one, or its output a short
delay and the port it drives a long one. A port that is wired straight to a
port of the block keeps the block's 40%, which is the share of the PCIe
controller and the back end.

==============================  ========  ========  ===========================
Interface (driver to receiver)  Output    Input     Path that needs it
==============================  ========  ========  ===========================
kh_pm ``clr_o``, ``pm_ctl_o``   80%       20%       clear and drain to readies
to every ``clr_i``,                                 and busy in most units (up
``pm_ctl_i``                                        to 750 ps in kh_media)
every ``busy_o`` to kh_pm       25%       75%       kh_media ``rd_chunk_room_i``
``busy_i``                                          to ``busy_o`` (824 ps)
wake terms to kh_pm ``wake_i``  30-50%    70%       kh_regs ``msix_rsp_i`` to
(kh_regs ``sq_db_o`` and                            ``sq_db_o`` (335 ps)
``cq_db_o`` at 30%)
kh_dmard beat to kh_pi          70%       30%       kh_pi beat valid to ready
``wr_beat``                                         (272 ps)
kh_buf ``rd_beat`` to kh_pi     70%       30%       kh_pi beat valid to ready
``rd_beat``                                         (280 ps)
kh_pi ``rd_beat`` to kh_dmawr   70%       30%       kh_dmawr beat valid to
``beat``                                            ready (245 ps)
kh_pi ``wr_beat`` to kh_buf     70%       30%       kh_buf beat valid to
``wr_beat``                                         ``fw_hold_o`` (196 ps)
kh_ptrwalk ``seg_wr`` to        75%       25%       kh_dmawr segment to ready
kh_dmawr ``seg``                                    (349 ps)
kh_cmdctx ``cancel_o`` to       70%       30%       kh_media cancel to
every ``cancel_i``                                  ``fill_out_o`` (589 ps)
kh_cmdctx ``cpl_req`` to        70%       30%       kh_cpl request to
kh_cpl                                              ``sqhd_qid_o`` (250 ps)
kh_cpl ``sqhd_qid_o`` to        40%       60%       kh_cpl ``clr_i`` to
kh_regs                                             ``sqhd_qid_o`` (624 ps)
kh_cmdctx ``media_job`` to      70%       30%       kh_media job to ready
kh_media                                            (605 ps)
kh_media ``media_job_ready_o``  40%       60%       the same path
to kh_cmdctx
kh_media ``fill_out_o`` to      35%       65%       kh_media flop to
kh_cmdctx                                           ``fill_out_o`` (1,275 ps)
                                                    and cancel to it
kh_media ``slot_req`` to        75%       25%       kh_buf request to port 0
kh_buf                                              end marks (425 ps)
kh_buf ``slot_rsp`` to          70%       30%       kh_media response to
kh_media                                            ``fill_out_o`` (264 ps)
kh_media ``rd_chunk`` to        75%       25%       kh_ptrwalk chunk to ready
kh_ptrwalk                                          (331 ps)
kh_ptrwalk ``walker_bind`` to   70%       30%       kh_media binding valid to
kh_media                                            ready (43 ps)
kh_ptrwalk ``rd_chunk_room_o``  85%       15%       kh_media ``rd_chunk_room_i``
to kh_media                                         to flops (1,659 ps) and on
                                                    to ``busy_o`` (824 ps)
==============================  ========  ========  ===========================

The delays in the last column are those of the units synthesized alone at
the layout size with the ABC area script (``ABC_AREA=1 make synth
SYNTH_TOPS=<unit> KH_BUILD=small NUM_CORES=1``), before placement, and were
used to place the split. The readies that the glue of ``kh_nvme`` gates
with the clock enables (``port_en``) and the wake terms that it combines
pass one or two gates between the units, and the host AXI multiplexers sit
between the units and the host ports. Those gates and the wires between
units are not in any unit's budget, so only the stitched run times them.
``syn/kh_nvme.sdc`` fails on a port that its table names and the unit lacks.

Every port delay is referenced to the clock pin of one flop of the design
(the first by instance name), not to the clock port. Before clock tree
synthesis the clock is ideal and the two are the same. Once the clock is
propagated, the port delays start where the design's own flops see the
clock, as they would for a neighbouring unit on the same tree. Referenced to
the clock port, a unit laid out alone saw its inputs arrive one tree
insertion delay (about 300 ps) early at every flop, and the hold repair of
kh_sqarb ran out of buffers (4,720 inserted for 3,232 failing ends).

The clock gates need no constraint of their own. OpenSTA carries the clock
through each ICG cell, so every gated unit clock is timed as ``clk``, and
the enable of each gate is checked against it.

The constraint file holds exactly one exception:

==============================  =============================================
Exception                       Reason
==============================  =============================================
false path from ``rst_ni``,     ``rst_ni`` clears the reset synchronizer
at the top (``kh_nvme``) only   at once and is released through it, and in
                                scan mode the tester holds it steady. A unit
                                on its own gets its reset from that
                                synchronizer, so there ``rst_ni`` is timed
                                like any input.
==============================  =============================================

Results
-------

Tables in RAMs
~~~~~~~~~~~~~~

The pointer file of kh_regs, the per-tag state of kh_cmdctx, the slot owners and
crossbar of kh_buf, the per-burst state of kh_dmard, the list rows of
kh_ptrwalk and the staging and lists of kh_cpl now sit in ``kh_rf_1r1w`` and
``kh_sram_sp``, and kh_buf takes its banks and slots from ``kh_cfg_t``. Each
unit was synthesized alone with ``make synth SYNTH_TOPS=<unit> KH_BUILD=small
NUM_CORES=1`` (ABC speed script) on its own branch of the change, before the
branches were merged. The merged RTL was then synthesized as a whole (see
"Whole design"). The figures before come from the runs described
under "Place and route" and "Units of the stitched run", on the RTL of the
previous landing. The sections further down give each unit by block.

==============  ============  ===========  ======  ======  ============
Unit            Cells before  Cells after  Flops   Macros  WNS (ps)
==============  ============  ===========  ======  ======  ============
``kh_regs``     13,895        17,142       2,684   0       37.7
``kh_cmdctx``   73,234        62,869       11,855  20      152.9
``kh_buf``      130,598       63,574       9,283   9       -47.2
``kh_dmard``    103,691       60,532       9,961   11      20.6
``kh_ptrwalk``  103,739       41,204       6,246   6       -147.9
``kh_cpl``      61,793        25,202       4,705   4       98.6
==============  ============  ===========  ======  ======  ============

kh_regs grew at the layout size, because its 22 register files of 5 entries
are flops there, and shrank from 163,139 to 34,003 cells at the full size.
kh_cpl and kh_regs are now below the 30,000 cells that the flow places and
routes in about an hour. kh_cmdctx, kh_buf, kh_dmard and kh_ptrwalk are not.
kh_buf has since moved its data path into register files, which gives
35,761 cells, 3,584 flops, 33 macros and 64.3 ps of slack (see "Data path of
kh_buf"). A run of the RTL just before that move gave 63,252 cells and
-46.7 ps, against the 63,574 cells and -47.2 ps in the table.
In kh_buf about 7,400 of the flops are the 256-bit data path (port queues,
return FIFOs, port data and staging registers), and in kh_dmard the bank
write queues and the output queue hold 6,376 flops in queues of 8 entries or
fewer. kh_cmdctx keeps the valid bits of its CID table in flops, because a
clear empties every set at once, and an admin entry store of exactly 4,096
bits. kh_media (56,995), kh_dmawr (28,420), kh_pi (24,681) and kh_sqarb
(21,569) were not changed by this work, except the read ports and fetch
rules of kh_sqarb, and were not synthesized again. No unit above 30,000
cells has been split into submodules for layout. The failing ends of
kh_buf and kh_ptrwalk are ``clr_i`` to ``slot_req_ready_o`` and
``pm_ctl_i`` to the walkers' held entries, paths that start at flops of
kh_pm at the top.

At the full size, kh_regs gives 34,003 cells (WNS -11.9 ps on two
port-to-port ends, ``clr_i`` to the doorbell wakes), kh_dmard 70,490 cells
(47.4 ps), kh_ptrwalk 44,938 cells (-90.8 ps) and kh_cpl 52,552 cells (40.7
ps, area script), against 163,139, 130,471, 116,118 and 89,632 before. The
full size of kh_cmdctx and kh_buf, the stitched whole design at the full size
and the lean build were not synthesized on this RTL.

Data path of kh_buf
~~~~~~~~~~~~~~~~~~~

The write data of each write port and the return queue of each read port
now sit in ``kh_rf_1r1w`` register files of 32 words of 256 and 272 bits
(six ``fakeregfile_32x46`` each, 24 in all), and the two port data
registers are gone. The queue of each port keeps only its slot, beat and
flags in flops, and a return queue keeps a 2-entry output FIFO. The table
below comes from a hierarchical Yosys run of kh_buf at the layout size
(``syn/hier_stat.tcl`` with ``KH_DEFINES="-D KH_SMALL_BUILD"``, generic
cells before mapping, summed per submodule by ``syn/hier_stat.py``), so its
totals differ from those of ``make synth``.

==================  ==============  ==============  ==========================================
Submodule           Before          This RTL        What it holds
                    (cells/flops)   (cells/flops)
==================  ==============  ==============  ==========================================
kh_buf_xbar         29,134 / 7,691  16,081 / 1,909  request queues, bank arbitration, bank
                                                    stage, return path; before also the
                                                    write data in the queues (2 x 4 x 256
                                                    bits), the port data registers (2 x 256)
                                                    and the return FIFOs (2 x 8 x 272)
kh_buf_regs         2,690 / 470     2,681 / 470     firmware window, 256-bit staging
                                                    register, four 32-bit counters
kh_buf_alloc        2,172 / 443     2,173 / 443     slot states and free map, class counts,
                                                    execute stage, owner table (flops at
                                                    16 slots)
kh_buf_rport        1,094 / 415     1,093 / 415     chunk reads, header and end FIFOs
kh_buf_axi          1,066 / 197     1,103 / 197     back-end AW, AR and B FIFOs, burst state
kh_buf_wport        566 / 243       578 / 245       chunk state, end and fill FIFOs
chunk read skid     425 / 277       425 / 277       two chunk read requests
kh_buf              131 / 41        144 / 44        slot operations of kh_media, events
total               37,278 / 9,777  24,278 / 4,000
==================  ==============  ==============  ==========================================

Of the crossbar's 16,081 cells, the two return queues take 2,456 (1,130
flops, almost all in their output FIFOs), the four request queues 1,140 and
its own logic 12,185, nearly all of it the 256-bit selects. The return queue
is now 32 places deep, the smallest macro, against 8 before.

Whole design at the full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_JOBS=2 NUM_CORES=1`` synthesizes the twelve units apart at the full size and times the stitched
design in one OpenSTA run. It was run twice, with the SDC of the 40% port budget (the unit budgets do not enter the
stitched timing, whose only ports are those of the block).

==============================  ======================  ======================
Figure (full size)              commit d88627c          commit f5555e8
==============================  ======================  ======================
RTL digest                      ``3d0a6cde5683``        ``16e2c5b8ff29``
cells                           746,403                 730,643
flops                           83,654                  85,272
RAM macros                      341                     341
area (um2)                      335,870.6               334,595.1
area of macros (um2)            243,081.0               243,081.0
setup WNS at WC                 -57.6 ps                133.5 ps
setup TNS at WC                 -11,189.1 ps            0.0 ps
failing endpoints               422                     0
synthesis wall time             1,077 s                 1,374 s
==============================  ======================  ======================

On commit d88627c the 20 worst of the 422 failing ends, which are all that the report lists, ran from the clear flop of kh_pm through the chunk room of kh_ptrwalk, which was
the ready of a walker's hold FIFO and so carried the clear, into the delivery logic of kh_media and its window state
(``u_media/u_ctx.win_st_o``). The chunk room now comes from the count flops of that FIFO, and the same path, from
``count_o`` of a walker's hold FIFO to ``win_st_o``, is the worst of commit f5555e8 at 133.5 ps. The
lean build was not synthesized.

Whole design
~~~~~~~~~~~~

``make synth KH_BUILD=small SYNTH_JOBS=3 NUM_CORES=1`` was run on the RTL
of commit 5692e07 (digest ``ab8c0c5fab25``) for the gate-level checks. It
took 1,307 s of wall time on a machine with a load average of up to 43, and
its largest process held 1.8 GB. It gave 393,582 cells, of which 81 RAM
macros, 58,969 flops and 10 clock gates, an area of 95,362.5 um2 (macros
43,042.3 um2), a setup WNS of 187.8 ps at WC (``s_buf_wvalid_i`` to
``s_buf_wready_o``) with no failing end, and 320.2 ps of slack between flops
(``r_q`` to ``held_q`` in walker 0 of kh_ptrwalk). The figures and the unit
table below are those of the earlier run.

An earlier run of the same command (ABC speed script) synthesized and
timed the stitched design at the layout size on the RTL with the digest ``cb1520afbbb0``, with the tables in register files and
RAMs. The run took 963 s of wall time on a shared machine, of which the
twelve units took 793 s, three at a time.

==============================  ==============================================
Figure (layout size)            Value
==============================  ==============================================
cells                           416,842, of which 52 RAM macros
flops                           64,843
clock gates                     10 ICG cells
area                            95,729.9 um2, of which macros 39,881.2 um2
registers not clocked by clk    0
setup WNS at WC                 183.1 ps
setup TNS at WC                 0.0 ps
failing endpoints               0
worst path between flops        364.3 ps of slack
==============================  ==============================================

The whole design at the layout size meets 480 MHz before placement. Its
worst path runs from the input ``m_mreq_tready_i`` into the outstanding
counters of kh_media (``u_media/u_ctx.outstanding_o``, 183.1 ps), followed
by the port-to-port paths ``s_buf_wvalid_i`` to ``s_buf_wready_o`` (193.2
ps) and ``msix_func_mask_i`` to ``msix_valid_o`` (222.8 ps). The closest
path between flops lies in the list unit of a walker of kh_ptrwalk, from
``f_pfn_q`` to ``f_pfn_next_q`` (364.3 ps), and the next ones run from
``cur_pfn_q`` to ``cur_pfn_next_q`` in the walkers (385.6 ps) and from the
slot allocator of kh_media to ``media_room_o`` (398.3 ps).

The units of the same run, each timed alone with the port budget, are
listed below. The glue is what the stitched figures hold besides them.

==============  =======  ======  ======  ===========  ========  =========
Unit            Cells    Flops   Macros  Area (um2)   WNS (ps)  Synthesis
                                                      alone     (s)
==============  =======  ======  ======  ===========  ========  =========
``kh_regs``     17,142   2,684   0       2,306.3      37.7      35
``kh_buf``      63,252   9,283   9       31,570.1     -46.7     68
``kh_dmard``    61,548   9,985   11      14,868.9     30.5      97
``kh_cmdctx``   63,018   11,885  20      14,623.2     171.0     117
``kh_ptrwalk``  42,006   6,246   6       6,244.5      -167.0    141
``kh_media``    56,623   5,809   1       8,505.4      -329.5    629
``kh_cpl``      25,012   4,705   4       4,039.3      -153.2    51
``kh_sqarb``    21,606   4,356   1       4,630.4      130.7     112
``kh_irq``      8,609    1,679   0       1,272.0      187.4     64
``kh_dmawr``    28,286   3,875   0       3,614.6      142.2     261
``kh_pi``       24,681   3,457   0       3,353.1      43.0      279
``kh_pm``       686      114     0       94.9         871.2     67
glue            4,373    765     0       607.2
==============  =======  ======  ======  ===========  ========  =========

Every failing end of a unit alone is a path from a port to a port, which
the stitched run times between flops instead: ``pm_ctl_i`` to ``busy_o`` in
kh_media (-329.5 ps), ``clr_i`` to ``rel_wr_ready_o`` in kh_ptrwalk (-167.0
ps), ``clr_i`` to ``sqhd_qid_o`` in kh_cpl (-153.2 ps) and ``clr_i`` to
``slot_req_ready_o`` in kh_buf (-46.7 ps). kh_buf, kh_dmard, kh_cmdctx,
kh_ptrwalk and kh_media are still above the 30,000 cells that the flow
places and routes in about an hour. The full size and the lean build were
not synthesized on this RTL.

Earlier runs
~~~~~~~~~~~~

The runs below were made before the tables moved into register files and
RAMs. ``make synth SYNTH_JOBS=4 NUM_CORES=1 ABC_AREA=1`` finished the
stitched run of the whole design for the first time, on older RTL (digest
``637795762988``). The twelve units took 10,704 s in all, on a
machine with a load average of 20 to 70 on 8 cores, and the stitched timing
run about 15 minutes. The changes listed under "Port registers in
kh_ptrwalk and kh_cmdctx" were not part of it, and the lean build was not
synthesized.

==============================  ==============================================
Figure                          Value
==============================  ==============================================
cells                           1,110,736
flops                           136,089
clock gates                     10 ICG cells
RAM macros                      100
area                            350,535.7 um2, of which macros 209,026.5 um2
registers not clocked by clk    0
setup WNS at WC                 -114.8 ps
setup TNS at WC                 -150.0 ps
failing endpoints               2
worst path between flops        13.2 ps of slack
==============================  ==============================================

The two failing paths run from the BAR0 input ``s_bar_wvalid_i`` through the
burst engine of kh_regs straight to the outputs ``s_bar_awready_o`` (-114.8
ps) and ``s_bar_arready_o`` (-35.2 ps), so they are timed against the 20%
port-to-port budget. Skid buffers on the BAR0 intake of kh_regs have since
removed every path from a BAR0 input to an output of kh_regs (see "BAR0
intake of kh_regs"), but the stitched run has not been repeated on that RTL.
Every path between flops meets the clock. The closest ones are inside
kh_media, from the slot allocator's answer to the context counters (13.2 ps
and 20.9 ps), and from kh_media's fill FIFO to the media job queue of
kh_cmdctx (54.2 ps).

At the layout size, ``make synth KH_BUILD=small SYNTH_JOBS=3 NUM_CORES=1``
(ABC speed script) finished the stitched run on the RTL of the previous
landing (digest ``1c4f37a34221``, before the BAR0 intake skids, the drain
changes and the media job store) in 4,423 s, on the same
kind of loaded machine.

==============================  ==============================================
Figure (layout size)            Value
==============================  ==============================================
cells                           631,742, of which 44 RAM macros
flops                           95,789
clock gates                     10 ICG cells
area                            186,762.8 um2, of which macros 102,895.8 um2
registers not clocked by clk    0
setup WNS at WC                 -95.4 ps
setup TNS at WC                 -152.0 ps
failing endpoints               2
worst path between flops        291.0 ps of slack
==============================  ==============================================

Its two failing ends are the same BAR0 port-to-port paths, from
``s_bar_wvalid_i`` to ``s_bar_awready_o`` (-95.4 ps) and ``s_bar_arready_o``
(-56.6 ps). Every other path meets the clock.

The stitched run at the layout size was then repeated on the RTL before the
storage change (``make synth KH_BUILD=small``, ABC speed script). Ten units were
synthesized with ``SYNTH_JOBS=2 NUM_CORES=1`` from the digest
``c0389e88d17d``, and kh_irq and kh_regs, the only units whose RTL changed
after it, again from the digest ``3220091d6efd``, which was then stitched
with its own glue (``SYNTH_REUSE=1``, which warns for the ten older units).
The units took 16,514 s in all on a machine shared with layout runs and
test builds, and the stitched timing ran in about 10 minutes.

==============================  ==============================================
Figure (layout size)            Value
==============================  ==============================================
cells                           645,831, of which 45 RAM macros
flops                           97,913
clock gates                     10 ICG cells
area                            190,116.7 um2, of which macros 104,413.3 um2
registers not clocked by clk    0
setup WNS at WC                 81.8 ps
setup TNS at WC                 0.0 ps
failing endpoints               0
worst path between flops        275.1 ps of slack
==============================  ==============================================

That netlist also met 480 MHz before placement. The
worst path was the port-to-port path of the buffer slave from
``s_buf_wvalid_i`` to ``s_buf_wready_o`` (81.8 ps), then
``msix_func_mask_i`` to ``msix_valid_o`` (218.1 ps) and
``m_mreq_tready_i`` into the outstanding counters of kh_media (225.8 ps).
The closest path between flops ran from the state of kh_pm into a walker
of kh_ptrwalk (275.1 ps).

The stitched figures take the synchronized reset ``rst_n`` as ideal, with no delay
and a 20 ps slew at its driver (``syn/stitch_report.tcl``), because it
reaches about 45,000 pins and is buffered as a tree at placement. Without
that, the first run of the same netlists gave -259,440.3 ps on 98 endpoints,
all of them the error status flops of kh_media (``err_st_q``), whose enable
took the reset and the clear because they were written in the reset block.
That logic now sits in a block of its own, so neither signal reaches those
enables. Recovery and removal checks are off, as described below, and no
other high-fanout net was treated this way.

Units alone, after the timing changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These units of the stitched run had finished when this page was last
written. They are timed alone with the port budget, on the RTL with the
digest ``b832c7162206``, mapped with the area script (``make synth
SYNTH_JOBS=4 NUM_CORES=1 ABC_AREA=1``, from 1,683 s for ``kh_cpl`` to
2,781 s for ``kh_regs``, four at a time).

==============  =======  ======  ======  =================  ========  ============  =======  ============
Unit            Cells    Flops   Macros  Area (um2),        WNS (ps)  TNS (ps)      Failing  Flop to flop
                                         macros in ( )                              ends     WNS (ps)
==============  =======  ======  ======  =================  ========  ============  =======  ============
``kh_regs``     156,220  14,152  0       18,675 (0)         -204.9    -5,926.0      52       905.6
``kh_buf``      147,340  19,300  65      197,693 (178,872)  -331.7    -140,554.4    640      385.5
``kh_dmard``    128,188  21,062  4       28,365 (11,008)    -287.4    -1,588.2      236      683.9
``kh_cpl``      89,632   13,619  11      16,058 (3,784)     205.3     0.0           0        854.5
==============  =======  ======  ======  =================  ========  ============  =======  ============

In ``kh_buf`` every failing path now starts at ``clr_i``, which arrives at
833 ps under the port budget and gates the allocator's operation port
before the slot counts (worst: ``clr_i`` to ``u_alloc.rd_count_o[7]``). At
the top ``clr_i`` comes from the ``clr_q`` flop of kh_pm. No path between
flops of kh_buf fails. In ``kh_regs`` the CQ free count no longer appears
among the failing paths. What fails is still between ports: ``clr_i`` to
``bar_rsp_o`` (-204.9 ps), ``bar_req_i`` to the doorbell pulse ``sq_db_o``
(-171.9 ps), and the read ports toward kh_cpl, ``cq_rd_qid_i`` to
``cq_rd_head_o`` and ``cq_rd_tail_o`` (-143.6 ps) and ``sqhd_qid_i`` to
``sqhd_o`` (-128.2 ps). No path between flops of kh_regs fails.
``kh_dmard`` is unchanged, and its worst path is still ``seg_i`` to
``seg_ready_o``. The speed script was not used, so its run time on
``kh_regs`` was not measured again.

Top-level glue
~~~~~~~~~~~~~~

The glue is what ``kh_nvme`` holds outside the twelve units: the reset
synchronizer, the ten clock gates, the host AXI read and write multiplexers
and the ready masks of gated units. ``syn/glue.tcl`` maps it in about three
minutes of wall time on a loaded machine (RTL digest ``36767ff5f0ab``, ABC
speed script). OpenSTA linked it with empty modules in place of the units,
which checks the stitching (every port of every unit connects, every
register is clocked through its gate) and times the glue alone.

=============================  =========================================
Figure                         Value
=============================  =========================================
cells                          4,338, of which 765 flops and 10 ICG cells
area                           605.8 um2
setup WNS at WC, glue alone    929.5 ps, no failing endpoint
worst path between flops       1644.2 ps of slack
unclocked registers            0
=============================  =========================================

Units alone, before the timing changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were measured by ``make synth SYNTH_TOPS=...`` with each
unit as its own top, on the RTL whose copy has the digest ``359ea4efdeff``
(default build, slow corner, before placement), before the changes described
under "Worst paths". They are the last complete unit figures. ABC with the
speed script took over 40 minutes on ``kh_regs`` alone and was stopped, so
every unit but ``kh_pm`` and ``kh_irq`` was mapped with the area script
(``ABC_AREA=1``). Slack from the area script is lower than the speed script
would give.

==============  =======  ============  ======  ======  =================  ========  =======  ============
Unit            Mapping  Cells         Flops   Macros  Area (um2),        WNS (ps)  Failing  Flop to flop
                                                       macros in ( )                ends     WNS (ps)
==============  =======  ============  ======  ======  =================  ========  =======  ============
``kh_pm``       speed    647           109     0       89 (0)             812.1     0        1489.4
``kh_irq``      speed    40,602        5,221   3       6,413 (1,032)      168.3     0        not measured
``kh_regs``     area     154,259       14,104  0       18,371 (0)         -545.8    100      not measured
``kh_sqarb``    area     82,620        9,493   4       14,169 (3,784)     95.1      0        1014.7
``kh_cmdctx``   area     106,581       16,657  12      23,135 (9,030)     -236.2    7        not measured
``kh_dmard``    area     128,251       21,062  4       28,372 (11,008)    -297.7    11       687.5
``kh_dmawr``    area     36,216        4,273   0       4,302 (0)          1.4       0        not measured
``kh_buf``      area     143,494       19,012  65      197,311 (178,872)  -1248.8   2,111    not measured
``kh_pi``       area     28,656        3,455   0       3,735 (0)          22.1      0        not measured
``kh_cpl``      area     89,874        13,619  11      15,979 (3,784)     210.1     0        807.2
``kh_ptrwalk``  area     not finished
``kh_media``    area     not finished
==============  =======  ============  ======  ======  =================  ========  =======  ============

The ten units that finished add up to 811,200 cells, far past the 40,000
cells at which ``make pnr`` has to take the design unit by unit or at
reduced sizes.
"Not measured" marks units that were synthesized before the flop-to-flop
line was added to the summary.

Worst paths
~~~~~~~~~~~

Every unit was timed alone, so most of its worst paths run from an input
port to an output port through the port budget of 20% of the period. At the
top, the same paths start at a flop in a neighbouring unit and may end in
one, so they are real, but their slack there depends on the neighbours. The
table gives the paths as they were measured, and the changes that have been
made to them since:

* ``kh_buf``: port 0 takes a header only with a write slot already held by
  the allocator, and claims it in the handshake cycle, so
  ``wr_beat_ready_o`` depends only on flops of kh_buf. The cancel bit of the
  chunk-end head is registered. Chunk reads enter port 1 through a skid
  buffer. See doc/units/kh_buf.rst.
* ``kh_regs``: the CQ free count and the SQ head and tail reads are
  registered in kh_regs, and kh_sqarb reads them one stage later in place of
  its own registers, so the credit check is unchanged.
* ``kh_cmdctx``: ``clr_o`` of kh_pm is already a flop (``clr_q``), so at the
  top this path starts at a flop in kh_pm and crosses kh_cmdctx into
  kh_sqarb. Its ready still depends on ``clr_i`` and on the take logic, which
  has to change in kh_cmdctx itself.
* ``kh_dmard``: not changed here.

None of these changes has been measured by a finished ``make synth`` yet.

kh_irq was timed alone again after ``msix_func_mask_i`` and ``msix_enable_i``
were made to gate ``msix_valid_o`` in the same cycle (doc/units/kh_irq.rst),
on the RTL whose copy has the digest ``63a211b072dd`` (``make synth
SYNTH_TOPS=kh_irq NUM_CORES=1``, speed script). It has 42,470 cells and 5,264
flops, and meets the clock with 96.5 ps of slack and no failing end. The
worst path is the new one from ``msix_func_mask_i`` to ``msix_valid_o``,
within the 20% port-to-port budget, and the worst path between flops has
1090.0 ps of slack (the message queue head to ``msg_count_q``).

kh_irq was timed alone once more after the stale marks of the message queue
and ``pending_open_o`` were added (digest ``95e3cc99b80e``), together with the
RTL just before that change (digest ``c0389e88d17d``). ``make synth
SYNTH_TOPS=kh_irq NUM_CORES=1`` wrote both netlists, but its timing step
stopped in ``syn/kh_nvme.sdc``, whose first version of the reference pin of
the port delays passed a list to ``get_full_name`` (corrected since). Each
netlist was therefore timed by ``syn/synth_report.tcl`` with the constraint
file as it was before the reference pin was added. Before clock tree synthesis
the reference pin does not change any delay.

=============================  ==================  ==================
Figure                         before the change   after the change
=============================  ==================  ==================
cells                          51,706              56,144
flops                          5,264               5,371
area, macros included          7,701.1 um2         7,909.7 um2
setup WNS at WC                66.4 ps             115.1 ps
failing ends                   0                   0
worst slack between flops      1,135.5 ps          981.8 ps
=============================  ==================  ==================

In both runs the worst path is ``msix_func_mask_i`` to ``msix_valid_o``.
After the change the worst path between flops runs from the table request
register through the pick hold into the mask of the message arbiter. The
42,470 cells above were mapped from older RTL, and why they differ from the
first column has not been looked into.

.. list-table::
   :header-rows: 1
   :widths: 12 10 30 48

   * - Unit
     - Slack (ps)
     - Start and end
     - Logic on the path
   * - ``kh_buf``
     - -1248.8
     - ``cancel_i[230]`` to ``wr_beat_ready_o``
     - In ``kh_buf_wport``, ``cancel_i`` is picked by the tag at the head of
       the chunk-end FIFO (a 512-way mux). The result decides ``end_op``,
       which steers the allocator request, and the allocator's grant and
       ``op_ok_i`` come back in the same cycle into ``start_done`` and so
       into ``beat_ready_o``. The same cone ends at the slot state flops of
       ``kh_buf_alloc`` (``state_q``, -502.4 ps). 2,111 endpoints fail.
   * - ``kh_regs``
     - -545.8
     - ``cq_free_qid_i[2]`` to ``cq_free_o[4]``
     - In ``kh_regs_ptr``, ``pick`` selects the CQ head, tail and size of
       the queue from 129 entries each, then a compare, a subtract and a
       three-input add give the free count, all between an input and an
       output. 100 endpoints fail.
   * - ``kh_dmard``
     - -297.7
     - ``seg_i`` (walker field) to ``seg_ready_o``
     - ``seg_i.walker`` looks up ``bound_q`` and ``bound_stream_q``, which
       choose the stream (or the first free one), and the stream then
       selects ``seg_room``, ``hdr_room`` and ``dropping``, all to build a
       ready that depends on the offered data. The same input reaches the
       header ring of a stream (-15.2 ps).
   * - ``kh_cmdctx``
     - -236.2
     - ``clr_i`` to ``sqe_ready_o``
     - In ``kh_cmdctx_entry``, ``clr_i`` gates ``can_load``, which with the
       lookup grant and the tag supply forms ``take_io``, ``take_adm`` and
       ``to_park`` and so ``sqe_ready_o``. ``clr_i`` to ``evt_ready_o``
       (-119.2 ps) runs through ``ev_load`` and the event arbiter in
       ``kh_cmdctx_retire``. 7 endpoints fail.
   * - ``kh_dmawr``
     - 1.4
     - ``seg_i`` to ``seg_ready_o``
     - ``seg_ready_o`` needs ``seg_need_trk`` and ``trk_free``, so the ready
       depends on the offered segment.
   * - ``kh_pi``
     - 22.1
     - ``clr_i`` to ``rd_beat_ready_o``
     - In ``kh_pi_rd``, ``in_ready_o`` is ``in_take``, which depends on
       ``in_valid_i``, the beat kind, ``clr_i`` and the pack count after
       this cycle's pop, so the ready waits for the offered beat.
   * - ``kh_sqarb``
     - 95.1
     - ``clr_i`` to ``sq_cfg_ready_o``
     - ``sq_cfg_ready_o`` is ``alive_q && !clr_i && !b_valid_q``, and
       ``clr_i`` gates other readies and the AXI read request. The worst
       flop-to-flop path (1014.7 ps) runs from ``wrr_q`` to ``fetching_q``.
   * - ``kh_irq``
     - 168.3
     - ``clr_i`` to ``rb_rsp_o.ready``
     - ``rb_rsp_o.ready`` is ``alive_q && !clr_i``, buffered to its load.
       The first path into a flop, ``msix_ready_i`` to ``msg_count_q``
       (318.5 ps), is the 32-bit message counter, whose carry chain was
       mapped as a chain of OR gates.
   * - ``kh_cpl``
     - 210.1
     - ``clr_i`` to ``axi_wr_req_o``
     - ``clr_i`` gates the AXI write request. The worst flop-to-flop path
       (807.2 ps) runs from ``g4_cqid_q`` to the phase bits ``phase_q``.
   * - ``kh_pm``
     - 812.1
     - ``rb_req_i[43]`` to ``prescale_q``
     - The register-bus address decode that loads the time-base prescaler.

Where the cells are
~~~~~~~~~~~~~~~~~~~

The table below comes from a hierarchical Yosys run of each unit up to the
coarse netlist (``read_slang --keep-hierarchy`` and ``synth -run begin:fine``,
then ``stat -width``), on the RTL before the changes of this run. Flop bits
and select bits are summed over the word-level cells of each module, so they
show where the logic is, not the mapped cell count. kh_fifo storage is
counted as memory there and does not appear in the flop bits.

.. list-table::
   :header-rows: 1
   :widths: 14 22 10 10 10 34

   * - Unit
     - Module
     - Flop bits
     - Select bits
     - Compare bits
     - What it holds
   * - ``kh_regs``
     - ``kh_regs_ptr``
     - 12,945
     - 34,562
     - 11,312
     - the pointer file, 129 queues of six 16-bit pointers, with 18 read
       selects of 129 entries and next-state logic for every queue
   * - ``kh_regs``
     - the rest
     - 792
     - 1,930
     - 524
     - BAR0 slave, controller state, firmware window
   * - ``kh_buf``
     - ``kh_buf_xbar``
     - 8,914
     - 9,021
     - 902
     - the bank stage, a 256-bit data register and row per bank
   * - ``kh_buf``
     - ``kh_buf_alloc``
     - 1,952
     - 4,364
     - 705
     - state, class and owner of 128 slots, read at one slot per cycle
   * - ``kh_cmdctx``
     - ``kh_cmdctx_retire``
     - 4,569
     - 26,927
     - 30
     - eight 512-bit status vectors with next-state logic for every tag,
       and two 512-way arbiters
   * - ``kh_cmdctx``
     - ``kh_rr_arb`` (3 of 512 ways)
     - 1,528
     - 6,110
     - 13,725
     - a grant compare and a mask compare per requester (counted as
       adder bits by Yosys)
   * - ``kh_dmard``
     - ``kh_dmard_reorder``
     - 1,609
     - 5,025
     - 8,928
     - per-tag state of 64 bursts compared every cycle, 4,108 adder bits

The tables that are read at one entry per cycle but kept in flops behind
wide selects, and where they should go:

* ``kh_regs_ptr``: the six pointer arrays belong in 1R1W register files, one
  copy per read port (SQ fetch, CQ posting, SQ head, CQ free count, doorbell
  check, firmware), with ``sq_nonempty`` and ``cq_room`` kept in flops and
  updated from each write, because kh_sqarb and kh_cpl need those flags for
  every queue at once. The update then reads the other pointer of the
  written queue a cycle ahead, which changes when a doorbell shows in
  ``sq_nonempty_o``, so it needs the contract with kh_sqarb to change first.
* ``kh_buf_alloc``: class and owner (11 bits per slot) are read at one slot
  per cycle and fit one 128-entry register file. The state field stays in
  flops, because the back-end checks and the free map need every slot.
* ``kh_buf_xbar``: the bank stage needs its own data register only for the
  write data. A shared register per port, steered by the grant, would save
  most of the 8,192 data flops, but changes the crossbar's stages.
* ``kh_cmdctx_retire``: the per-tag done, error and pending bits are now in
  a register file behind a read-modify-write pipeline, and the retire
  request vector became a retire queue (see kh_cmdctx by module below).
* ``kh_rr_arb`` (common): the mask after a grant can be built by a prefix OR
  of the one-hot grant instead of a compare per requester.
* ``kh_dmard_reorder``: the per-burst state is now in register files, with
  the first two bursts of each stream in flops (see "Cells of kh_dmard by
  block").

kh_cpl by submodule
~~~~~~~~~~~~~~~~~~~

The table below splits ``kh_cpl`` by instance. It comes from a hierarchical
Yosys run of ``kh_cpl`` alone (``read_slang -DSYNTHESIS --keep-hierarchy``,
generic ``synth`` and ``stat``, with ``-DKH_SMALL_BUILD`` for the layout
size), not from ``make synth``. The cells are Yosys generic gates, which
``make synth`` maps to about 1.2 to 1.4 ASAP7 cells each (89,632 and 61,793
mapped cells against 75,454 and 44,104 generic ones). A RAM wrapper mapped to
macros counts as a few cells. The layout size has 5 CQs, 32 tags, 16 burst
entries and merges of 8.

.. list-table::
   :header-rows: 1
   :widths: 22 9 9 9 9 42

   * - Instance
     - Cells, full
     - Flops, full
     - Cells, layout
     - Flops, layout
     - What it holds
   * - ``kh_cpl`` itself
     - 41,409
     - 4,691
     - 2,368
     - 530
     - per CQ: enable, halt, phase, mask and request bits, the 10-bit
       pending count with its adder, and the head and tail tag of the list;
       the grant stages G1 to G4, the intake and the window decode with its
       129-way read of the pending counts
   * - ``u_stage_ram``
     - 97
     - 1
     - 9,102
     - 2,871
     - the staging of entries by tag (``kh_sram_sp``, 87 bits a tag), in a
       macro at full size but in flops at the layout size, where 32 x 87
       bits is under the wrapper's 4,096-bit limit
   * - ``u_next_ram``
     - 15
     - 1
     - 574
     - 165
     - the list link by tag, flops at the layout size for the same reason
   * - ``u_cfg_ram``
     - 3
     - 0
     - 1,170
     - 462
     - base page, size, vector and interrupt enable of each CQ
   * - ``u_arb``
     - 1,407
     - 129
     - 45
     - 5
     - round robin over the CQ request vector
   * - ``u_post_fifo``
     - 657
     - 207
     - 651
     - 207
     - postings to kh_sqarb, 16 x 12
   * - ``u_window``
     - 285
     - 113
     - 285
     - 113
     - firmware window and its event queue
   * - ``u_post`` itself
     - 15,689
     - 4,146
     - 14,216
     - 3,626
     - the burst table (CQ, count, vector, stamp, and eight tags and SQ ids
       for each of 16 bursts), the write-response order lists for all 128
       AWIDs (valid, head and tail, 1,152 flops whatever the CQ count), the
       walk and the low half beat
   * - ``u_post.u_w_fifo``
     - 6,390
     - 2,324
     - 6,390
     - 2,324
     - W beats, 8 x 289
   * - ``u_post.u_desc_fifo``
     - 4,819
     - 1,695
     - 4,635
     - 1,631
     - granted bursts waiting for the walk, 16 deep
   * - ``u_post.u_aw_fifo``
     - 4,419
     - 1,551
     - 4,404
     - 1,551
     - AW requests, 16 deep
   * - ``u_post`` return and event FIFOs
     - 264
     - 135
     - 264
     - 135
     - tag and SQ returns and interrupt events

The reserved tail of each CQ is held in the pointer file of kh_regs, not in
kh_cpl. ``resv_tail_q``, ``staged_tag_q`` and ``staged_sq_q`` of
``kh_cpl.sv`` are simulation twins of the formal proof and are not
synthesized. At the layout size most of the cells were in the staging table
held in flops, in the burst table and AWID lists of ``kh_cpl_post`` and in
its three FIFOs. At full size the per-CQ flops of ``kh_cpl`` added about
39,000 generic cells.

The tables then moved as follows: the staging and link tables into
``kh_rf_1r1w`` by tag, the list head, list tail and phase of each CQ into
``kh_rf_1r1w`` by CQ (flops at the layout size, where they have 5 entries),
and the tags and SQ ids of the burst entries into one ``kh_rf_1r1w`` of
128 entries. The 128 AWID lists became an order kept by each of the 16
burst entries, the AW queue went from 16 to 4 entries, the walk queue from
16 to 8, and the W queue keeps two strobe bits a beat instead of 32. The
same hierarchical run then gives these figures (instances not listed are
unchanged).

.. list-table::
   :header-rows: 1
   :widths: 22 9 9 9 9 42

   * - Instance
     - Cells, full
     - Flops, full
     - Cells, layout
     - Flops, layout
     - What it holds
   * - ``kh_cpl`` itself
     - 26,040
     - 2,276
     - 2,139
     - 487
     - per CQ: enable, halt, mask and request bits and the pending count;
       the grant stages, intake and window
   * - register files of ``kh_cpl``
     - 533
     - 13
     - 143
     - 66
     - staging, link, list head, list tail and phase
   * - ``u_post`` itself
     - 4,133
     - 866
     - 4,352
     - 858
     - burst table with the AWID order, walk, returns (the entry file
       ``u_entry_rf`` is one macro at both sizes)
   * - ``u_post.u_w_fifo``
     - 5,469
     - 2,084
     - 5,624
     - 2,084
     - W beats, 8 x 259
   * - ``u_post.u_desc_fifo``
     - 2,259
     - 852
     - 2,262
     - 820
     - granted bursts, 8 deep
   * - ``u_post.u_aw_fifo``
     - 723
     - 393
     - 724
     - 393
     - AW requests, 4 deep
   * - whole unit
     - 41,848
     - 7,107
     - 17,740
     - 5,669
     -

``make synth`` of ``kh_cpl`` alone gives the following. The figures before
the change are those of the tables above.

===========================================  =======  ======  ======  ========  =======
Run                                          Cells    Flops   Macros  WNS (ps)  Failing
                                                                                ends
===========================================  =======  ======  ======  ========  =======
layout size before                           61,793   n/a     n/a     50.3      0
layout size, speed script                    25,202   4,705   4       98.6      0
full size before (``ABC_AREA=1``)            89,632   13,619  11      205.3     0
full size, area script                       52,552   6,307   31      40.7      0
===========================================  =======  ======  ======  ========  =======

The layout-size run is ``make synth SYNTH_TOPS=kh_cpl KH_BUILD=small NUM_CORES=1`` and the full-size run
``make synth SYNTH_TOPS=kh_cpl NUM_CORES=1 ABC_AREA=1``. At the layout size the worst path is ``clr_i`` to
``cpl_req_ready_o`` under
the port budget, and the worst path between flops (1,023.7 ps of slack) runs
from the CQ record to the burst limit in G3. The RTL digest of the run is
``542eacbb05cd``. The four macros are the staging table (two 32 x 46 tiles),
the link table (one) and the burst entries (one 128 x 64). At full size the
worst path is the same port path, with 40.7 ps of slack against 205.3 ps
before, and the worst path between flops (837.1 ps of slack) runs from
``g4_cqid_q`` to the write address of the phase file. The pending counts of 129 CQs remain in flops with an
adder each, which is most of what is left of ``kh_cpl`` itself at full size.
The request vector needs every count to be nonzero, and the window reads the
count of any CQ in the cycle of its access, so a move into a register file
needs a nonzero vector in flops, two copies of the counts and a window that
answers a cycle later.

kh_cmdctx by module
~~~~~~~~~~~~~~~~~~~

The table below comes from a hierarchical Yosys run of kh_cmdctx
(``syn/hier_stat.tcl``: ``read_slang --keep-hierarchy``, ``synth`` with the
hierarchy kept, then ``stat``, summed per submodule by ``syn/hier_stat.py``),
at the full size and at the layout size (``KH_DEFINES="-D KH_SMALL_BUILD"``). Cells
are Yosys generic gates and flops, so they are smaller than the ASAP7 cell
counts of ``make synth`` but show where the logic is. Flops are flop bits,
including RAM contents that the wrappers keep in flops. Each module's figure
includes its own submodules (queues, RAM wrappers, arbiters). "Before" is the
RTL of release 1.0, "after" the RTL with the tag state register file.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 10 10 42

   * - Module
     - Full, before (cells / flops)
     - Full, after
     - Layout, before
     - Layout, after
     - What it holds
   * - ``kh_cmdctx`` (own logic)
     - 1,432 / 721
     - 1,432 / 721
     - 1,081 / 721
     - 1,081 / 721
     - input gating, port registers, walk job merge
   * - ``kh_cmdctx_abort``
     - 195 / 41
     - 209 / 41
     - 195 / 41
     - 209 / 41
     - abort steps and the reuse watch
   * - ``kh_cmdctx_cid``
     - 13,136 / 1,418
     - 13,136 / 1,418
     - 13,136 / 1,418
     - 13,136 / 1,418
     - CID table: 4 ways of 256 x 33 in macros, 1,024 valid flops, insert history
   * - ``kh_cmdctx_ctx``
     - 112 / 3
     - 186 / 4
     - 5,391 / 1,685
     - 13 / 2
     - context RAM and its read port arbiter
   * - ``kh_cmdctx_entry``
     - 4,719 / 1,840
     - 4,719 / 1,840
     - 3,568 / 1,836
     - 3,584 / 1,836
     - park register, entry pipeline and checks
   * - ``kh_cmdctx_fw``
     - 18,394 / 5,982
     - 18,392 / 5,982
     - 16,520 / 5,562
     - 16,572 / 5,562
     - firmware window, mailbox, admin entry store (4,096 bits in flops)
   * - ``kh_cmdctx_mjob``
     - 12,109 / 581
     - 12,181 / 589
     - 11,596 / 3,116
     - 2,813 / 476
     - media job RAM, 8 order queues, class credits
   * - ``kh_cmdctx_retire``
     - 80,530 / 7,517
     - 33,281 / 4,050
     - 9,451 / 2,054
     - 4,374 / 1,133
     - event intake, tag state, walk job issue, retire, completions
   * - ``kh_cmdctx_tags``
     - 23,572 / 3,054
     - 23,572 / 3,054
     - 1,299 / 171
     - 1,296 / 171
     - tag pool, prefetch and the fence
   * - ``kh_fifo`` (walk jobs)
     - 830 / 540
     - 830 / 540
     - 830 / 540
     - 830 / 540
     - walk job output queue
   * - total
     - 155,037 / 21,699
     - 107,946 / 18,241
     - 63,075 / 17,146
     - 43,916 / 11,902
     -

``make synth SYNTH_TOPS=kh_cmdctx KH_BUILD=small NUM_CORES=1`` (speed
script) gives these figures at the layout size:

====================  ==================  ==========================
Figure                Release 1.0         Tag state register file
====================  ==================  ==========================
cells                 73,234              62,869
flops                 not recorded        11,855
macros                6                   20 (14 fakeregfile_32x46,
                                          4 fakeram7_256x34,
                                          2 fakeram7_64x256)
setup WNS at WC       163.0 ps            152.9 ps (``pm_ctl_i`` to
                                          ``busy_o``), no failing end
flop to flop          not recorded        970.3 ps of slack
====================  ==================  ==========================

The target of about 30,000 cells at the layout size is not met. The release
1.0 macro count is that of the hierarchical run, because the earlier
``make synth`` figures for the layout size give only cells and slack. The
full size was not synthesized with ``make synth`` for this change.

At the layout size the wrappers keep every array of 4,096 bits or less in
flops, so the order queues, the context RAM and the error RAM were flops there
before they became ``kh_rf_1r1w`` register files. The two largest modules
left at the layout size hold tables that are read and written at one or two
entries per cycle but stay in flops:

* ``kh_cmdctx_cid``: the valid bits of 256 sets of four ways (1,024 flops)
  and the set decode for lookup, insert and free. They stay in flops because
  the clear must empty every set in one cycle. A register file would need a
  sweep or an epoch per entry.
* ``kh_cmdctx_fw``: the admin entry store of 8 x 512 bits is exactly 4,096
  bits, so ``kh_sram_sp`` keeps it in flops. A 64 x 64 register file would
  need the entry written in 8 steps and the transfer fields read in 3.

Other per-tag tables that stay in flops, and why:

* ``kh_cmdctx_tags``: the free vectors and the pending and batch vectors of
  the fence free any number of tags in one cycle. The cancelled-Write mark
  (504 bits) is written at one retire and read at one tag return per cycle
  and qualifies for a register file, but the return would then be decided a
  cycle later. It was left in flops.
* ``kh_cmdctx_retire``: the in-flight, cancel, Read ready, Write ready and
  the two queued vectors (see doc/units/kh_cmdctx.rst for the reason of each).
* ``kh_cmdctx_mjob``: the head of each order queue reads ``cancel_i`` of its
  tag, a 512-way select per queue.

Ready Reads now wait in an order queue of tags (a ``kh_rf_1r1w`` of 512 x 10)
instead of a 512-way round robin, which was 5,491 generic cells at the full
size. The full size was not synthesized after that change. At the layout size
the change, together with the counted fence of ``kh_cmdctx_tags``, gives these
figures (``make synth SYNTH_TOPS=kh_cmdctx KH_BUILD=small NUM_CORES=1`` and the
hierarchical run above):

====================  ==================  ==========================
Figure                Before              Read queue and fence
====================  ==================  ==========================
cells                 62,869              63,008
flops                 11,855              11,909
macros                20                  21 (15 fakeregfile_32x46,
                                          4 fakeram7_256x34,
                                          2 fakeram7_64x256)
setup WNS at WC       152.9 ps            217.2 ps (``pm_ctl_i`` to
                                          ``busy_o``), no failing end
flop to flop          970.3 ps of slack   979.8 ps of slack
====================  ==================  ==========================

At 32 tags the round robin was small, so the queue adds a register file and
saves little. The generic cells of the hierarchical run split as follows at
the layout size after the change:

=========================  ======  =====
Module                     Cells   Flops
=========================  ======  =====
``kh_cmdctx`` (own logic)  1,081   721
``kh_cmdctx_abort``        209     41
``kh_cmdctx_cid``          13,071  1,418
``kh_cmdctx_ctx``          13      2
``kh_cmdctx_entry``        3,579   1,836
``kh_cmdctx_fw``           16,554  5,562
``kh_cmdctx_mjob``         2,801   476
``kh_cmdctx_retire``       4,815   1,202
``kh_cmdctx_tags``         1,319   169
walk job output queue      830     540
walk job merge arbiter     8       2
total                      44,280  11,969
=========================  ======  =====

The CID table and the firmware window are 67% of the unit at this size and
hold the two tables listed above. The target of about 30,000 cells is
therefore still missed, and the move of the CID valid bits and of the admin
entry store into RAMs was not made.

Run time of the speed script
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The speed script repeats ``&syn2``, ``&if -g`` (delay-driven SOP balancing),
``&synch2`` and ``&nf`` five times on the whole flattened unit, after a
``&dch`` choice pass. Its run time grows much faster than the cell count on
logic with wide, reconvergent cones. ``kh_regs_ptr`` is that case: 94% of
``kh_regs``, where the doorbell check (seven 129-way selects of the
addressed queue and the window compares) feeds the next state of all 129
queues, and ``sq_nonempty`` and ``cq_room`` of every queue are computed from
those next-state values in the same cycle, so every flag's cone contains the
whole check. This is the likely cause, but it has not been confirmed by a
run: no speed-script run of a large unit finished on this machine (see
"Whole design"). Registering the free-count and SQ pointer reads removes
three of the 18 selects from the cones that end at ports, but not the
doorbell cone. Registering the doorbell check before the write would cut
it, at the cost of one more cycle from a doorbell to ``sq_nonempty_o``,
which changes the contract with kh_sqarb (it is still within the 4-cycle
doorbell target).

Units of the stitched run
~~~~~~~~~~~~~~~~~~~~~~~~~

A stitched run of ``make synth`` (``SYNTH_JOBS=3``, ``ABC_AREA=1``) was started on the RTL whose copy has the
digest ``97976d40e7a7``, which holds the timing changes above. Its units are synthesized one after another, and the
run had not reached the stitched timing when this page was written. The units that had finished gave the figures
below (default build, slow corner, before placement, each unit alone with the port budget).

==============  ============  ======  ======  =================  ========  =======  ============  ==========================
Unit            Cells         Flops   Macros  Area (um2),        WNS (ps)  Failing  Flop to flop  Worst path
                                              macros in ( )                ends     WNS (ps)
==============  ============  ======  ======  =================  ========  =======  ============  ==========================
``kh_buf``      147,340       19,300  65      197,693 (178,872)  -331.7    640      385.5         ``clr_i`` to the allocator
                                                                                                  class counters
``kh_cmdctx``   131,745       20,215  12      26,607 (9,030)     -262.9    7        712.5         ``clr_i`` to
                                                                                                  ``sqe_ready_o``
``kh_dmard``    130,471       21,517  4       28,679 (11,008)    37.1      0        674.4         ``pm_ctl_i`` to the
                                                                                                  reorder written bits
``kh_ptrwalk``  116,118       12,190  0       14,432 (0)         -325.4    55       444.1         ``axi_rd_rsp_i`` (R data)
                                                                                                  to the walkers' held
                                                                                                  entries
``kh_regs``     164,440       15,445  0       19,906 (0)         -220.1    52       876.9         ``bar_req_i`` to
                                                                                                  ``cq_db_o``
==============  ============  ======  ======  =================  ========  =======  ============  ==========================

kh_ptrwalk is timed here for the first time. Its failing paths run from the host R data port into the entries
that each walker holds, through the list unit's beat selection, so the R data should be registered at the unit's
input before it is unpacked.

Pointer file of kh_regs in register files
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pointer file now holds each field in ``kh_rf_1r1w`` copies, one per
reader (doc/units/kh_regs.rst). ``make synth SYNTH_TOPS=kh_regs NUM_CORES=1``
(speed script) and the same with ``KH_BUILD=small`` give:

=========  ======  ======  ============================  ========  ============================
Build      Cells   Flops   Macros                        WNS (ps)  Worst path
=========  ======  ======  ============================  ========  ============================
default    34,003  4,356   110 (``fakeregfile_32x46``)   -11.9     ``clr_i`` to ``sq_db_o``
small      17,142  2,684   0                             37.7      ``clr_i`` to ``sq_db_o``
=========  ======  ======  ============================  ========  ============================

Both are timed alone with the port budget. The two failing ends at full size
are ``clr_i`` to the wake pulses ``sq_db_o`` and ``cq_db_o`` through the BAR0
engine and the enabled-bit select of the doorbell's queue. The worst path
between flops is 396.1 ps, from the doorbell's stage 1 queue to a written bit
of the CQ head. At the layout size every copy is 5 x 16 flops, so the unit is
larger than with one flop per pointer (13,895 cells before), and still under
the 30,000 of one layout. The table below was measured on the flop pointer
file and no longer describes ``kh_regs_ptr``.

Cells of kh_regs by block
~~~~~~~~~~~~~~~~~~~~~~~~~

The table below comes from Yosys alone, without ABC: ``read_slang -DSYNTHESIS
--keep-hierarchy`` of the files of ``rtl/regs`` and ``rtl/common`` with
``kh_regs`` as the top, then ``proc; opt; memory; opt; techmap; opt`` and
``stat``. The counts are generic gates and flops (one per bit), so they show
where the logic is, not the mapped cell count. The rows inside
``kh_regs_ptr`` were found by running ``kh_regs_ptr`` alone again with one
group of outputs tied to zero and taking the difference.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Block
     - Cells
     - What it is
   * - ``kh_regs_ptr``
     - 113,978
     - the pointer file: 12,384 pointer flops and 258 enabled bits with their
       next-state logic, and every read select
   * - of which the queue flags
     - 18,189
     - ``sq_nonempty`` and ``cq_room``, a compare, an increment and two
       compares for each of the 129 queues in every cycle
   * - of which the firmware view
     - 13,468
     - six 16-bit and two 1-bit 129-way selects on the queue of PTR_QID
   * - of which the unit read ports
     - 18,020
     - eight 16-bit 129-way selects (``sq_rd``, ``cq_rd``, ``sqhd``, the free
       count) and the free count arithmetic
   * - of which the rest
     - 64,301
     - the pointer flops, their next state (clear, config and write for each
       queue) and the doorbell check (four 16-bit selects and the window
       compare)
   * - ``kh_regs_ctrl``
     - 8,214
     - CAP to ACQ, CSTS, the enable state machine, the queue configuration
       channels
   * - ``kh_regs_fw``
     - 2,591
     - APB slave, window 0 and the doorbell event FIFO (830)
   * - ``kh_regs_bar``
     - 1,489
     - burst engine, B and R FIFOs
   * - ``kh_regs``
     - 126,272
     - the whole unit

Every 16-bit select of one queue out of 129 costs about 2,050 generic cells,
so the 18 selects (eight to units, six to firmware and four for the doorbell
check) are about 37,000 of the 113,978 cells, and the flops and their
next-state logic are most of the rest. Only a register file removes them. Each pointer array needs
one read port per reader:

================  ===========================================  ======  =================
Array             Readers                                      Reads   Writers
================  ===========================================  ======  =================
SQ tail           ``sq_rd``, firmware, flag of a head write    3       doorbell, config
SQ head           ``sq_rd``, ``sqhd``, firmware, flag of a     4       kh_sqarb, config
                  doorbell
CQ head           doorbell check, ``cq_rd``, free count,       5       doorbell, config
                  firmware, flag of a tail write
CQ tail           doorbell check, ``cq_rd``, free count,       4       kh_cpl, config
                  firmware
SQ size           doorbell check, firmware                     2       config
CQ size           doorbell check, free count, firmware, flag   4       config
                  of a tail write
================  ===========================================  ======  =================

With the 1R1W fakeregfile macros of the PDK (the nearest is 128 x 64, with no
write mask), that is 22 copies of a 129 x 16 array, each written by every
writer of its array. Because a config and a pointer write can meet in one
cycle, each array also needs its writes merged into one port (the config can
wait a cycle, as it has a ready). The enabled bits and the flags stay in
flops, since kh_sqarb and kh_cpl need every queue at once. The doorbell check
then reads its queue a cycle ahead, from the address of the beat at the W skid
output, with a bypass for a pointer written in between, and the free count
gets one more stage, which changes its contract with kh_sqarb. This has not
been built.

Cells of kh_dmard by block
~~~~~~~~~~~~~~~~~~~~~~~~~~

kh_dmard keeps its per-burst state, its segment queues and its chunk header
queues in register files (``kh_rf_1r1w``), and only the tag free map, one
done flag per tag and the first two bursts of each context in flops (see
doc/units/kh_dmard.rst). ``make synth SYNTH_TOPS=kh_dmard NUM_CORES=1``, with
``KH_BUILD=small`` for the layout size, gives the unit alone with the port
budget at the slow corner. The runs after the change used the speed script.
The full-size figures before it are those of the stitched run above, which
was mapped with ``ABC_AREA=1``, and the layout-size ones those of the
layout-size table under "Place and route".

=====================  =============  =============  =============  =============
Figure                 Full size,     Full size,     Layout size,   Layout size,
                       before         after          before         after
=====================  =============  =============  =============  =============
cells                  130,471        70,490         103,691        60,532
flops                  21,517         10,054         not recorded   9,961
macros                 4              17             not recorded   11
area (um2)             28,679         21,106         not recorded   14,746
of which macros (um2)  11,008         12,079         not recorded   6,647
setup WNS at WC        37.1 ps        47.4 ps        210.7 ps       20.6 ps
=====================  =============  =============  =============  =============

The macros after the change are the four reorder banks (fakeram7_256x256,
and fakeram7_64x256 at the layout size), and fakeregfile_32x46 tiles for the
segment file (4) and the header file (3). At full size 6 more tiles hold the
beat-count, stream and link files of the 64 tags. At the layout size these
three have 8 entries and are flops. The worst path of the unit runs from ``pm_ctl_i``
(``clr_i`` at the layout size) to the read address of the segment file,
through the drop of a stream and the pop of its head segment, and the worst
path between flops from the tag free
map through the issue of a burst to the same address (681.9 ps at full size,
725.1 ps at the layout size). The layout size is still above the 30,000
cells that one layout run takes.

The breakdown below comes from a hierarchical Yosys run of ``kh_dmard``
(``read_slang -DSYNTHESIS --keep-hierarchy`` of the unit's files and the
macro stubs, ``synth -top kh_dmard``, then ``stat``), once on the RTL before
the change and once after it, in both sizes. The cells are Yosys generic
gates, not ASAP7 cells, and the flops are single-bit flops, kh_fifo storage
included. A register-file macro counts as one cell.

.. list-table::
   :header-rows: 1
   :widths: 16 36 12 12 12 12

   * - Block
     - What it holds
     - Full, before
     - Full, after
     - Layout, before
     - Layout, after
   * - intake and drain (``kh_dmard``)
     - 8 stream contexts, walker binding, drain scheduler, events, header
       counts; at full size mostly the 512-way selects of ``cancel_i`` by the
       tag of each context
     - 17,352 cells, 270 flops
     - 13,177 cells, 326 flops
     - 4,565 cells, 270 flops
     - 3,069 cells, 326 flops
   * - segment queues
     - 8 queues of 8 segments of 79 bits: 8 ``kh_fifo`` before, one register
       file (64 x 79) with a head register per context after
     - 13,584 cells, 5,152 flops
     - 2,043 cells, 725 flops, 4 macros
     - 13,584 cells, 5,152 flops
     - 2,034 cells, 725 flops, 4 macros
   * - header queues
     - 8 queues of 4 chunk headers of 137 bits: 8 ``kh_fifo`` before, one
       register file (32 x 137) after
     - 8,088 cells, 4,456 flops
     - 3 macros
     - 8,088 cells, 4,456 flops
     - 3 macros
   * - ``kh_dmard_issue``
     - burst cutting for 8 contexts, AR queue, tag free map, burst lists;
       before also the per-tag records (6 arrays of 64), after the link
       file and the first two bursts of each context
     - 14,644 cells, 2,615 flops
     - 7,340 cells, 1,044 flops, 2 macros
     - 5,794 cells, 724 flops
     - 6,561 cells, 1,109 flops
   * - ``kh_dmard_reorder``
     - before the beat counters, last beats, written bits and done network
       of every tag; after the intake stage, beat-count and stream files,
       done queue and done flags; the four banks in both
     - 9,230 cells, 1,609 flops, 4 macros
     - 2,708 cells, 569 flops, 8 macros
     - 1,992 cells, 206 flops, 4 macros
     - 2,039 cells, 485 flops, 4 macros
   * - bank write queues
     - four ``kh_fifo`` of 4 x 264 bits
     - 7,612 cells, 4,260 flops
     - 7,612 cells, 4,260 flops
     - 7,544 cells, 4,212 flops
     - 7,544 cells, 4,212 flops
   * - ``kh_dmard_align``
     - realigner stages, data and residue registers, 256-bit rotator
     - 3,865 cells, 832 flops
     - 4,045 cells, 558 flops
     - 3,865 cells, 832 flops
     - 4,045 cells, 558 flops
   * - output queue
     - ``kh_fifo`` of 8 x 270 bits
     - 5,666 cells, 2,164 flops
     - 5,666 cells, 2,164 flops
     - 5,666 cells, 2,164 flops
     - 5,666 cells, 2,164 flops
   * - intake skid
     - two ``seg_i`` entries
     - 704 cells, 463 flops
     - 704 cells, 463 flops
     - 704 cells, 463 flops
     - 704 cells, 463 flops
   * - total
     -
     - 80,745 cells, 21,821 flops, 4 macros
     - 43,298 cells, 10,109 flops, 17 macros
     - 51,802 cells, 18,479 flops, 4 macros
     - 31,665 cells, 10,042 flops, 11 macros

What remains at the layout size is mostly queues of 256-bit beats (the four
bank write queues and the output queue, 6,376 flops), which have 8 entries or
fewer and so stay in flops, and the burst cutting of ``kh_dmard_issue``,
which computes the next burst of all 8 contexts in every cycle. Bringing the
unit under 30,000 cells at the layout size needs those two changed, which
has not been done.

Port registers in kh_ptrwalk and kh_cmdctx
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two changes address the failing paths of the table above:

* ``kh_ptrwalk`` registers every list read beat (valid, ID, data, last and response) at its input, so the beat
  decode and the writes into the walkers' entry queues start from a flop (doc/units/kh_ptrwalk.rst).
* ``kh_cmdctx`` ends its entry port and its six event ports in one-place registers whose readies are flops, so
  ``sqe_ready_o`` and ``evt_ready_o`` no longer depend on ``clr_i``, the lookup grant or the tag state
  (doc/units/kh_cmdctx.rst).

``make synth SYNTH_TOPS=kh_ptrwalk ABC_AREA=1 NUM_CORES=1`` on the changed RTL (digest ``50da7e989427``, which
differs from the committed RTL only in formatting) gave the figures below, in 3,185 s on a machine with a load
average of 20 to 70 on 8 cores.

==============  ============  ======  ======  ==========  ========  ========  =======  ============
Unit            Cells         Flops   Macros  Area (um2)  WNS (ps)  TNS (ps)  Failing  Flop to flop
                                                                              ends     WNS (ps)
==============  ============  ======  ======  ==========  ========  ========  =======  ============
``kh_ptrwalk``  118,931       12,452  0       14,778      -72.4     -91.5     2        429.9
==============  ============  ======  ======  ==========  ========  ========  =======  ============

No path from the R data fails any more, and the worst path between flops starts at the new R register
(``r_q`` to a walker's ``held_q``). The two failing ends are ``clr_i`` to ``rel_wr_ready_o`` (-72.4 ps) and to
``rel_rd_ready_o`` (-19.1 ps). Both readies are ``~clr_i``, so only the fanout of ``clr_i``, which is not
buffered before placement, is on the path. Like ``walk_job_ready_o``, they still depend on ``clr_i``.

The kh_cmdctx change has not been measured. ``make synth SYNTH_TOPS=kh_cmdctx ABC_AREA=1 NUM_CORES=1`` on the
same digest had not finished when this page was written, so the kh_cmdctx figures of the table above (digest
``97976d40e7a7``) are still the last ones. Runs of both units on the RTL before the changes (digest
``637795762988``) were stopped during ABC mapping and gave no figures.

Cells of kh_ptrwalk by module
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table below comes from a hierarchical Yosys run, not from ``make synth``:
``read_slang -DSYNTHESIS --keep-hierarchy`` of the kh_ptrwalk files and the
common cells they use, with ``kh_ptrwalk`` as the top (``-DKH_SMALL_BUILD``
for the layout size), then ``synth -top kh_ptrwalk`` and ``stat``. The cells
are Yosys's generic gates after its own ABC pass, so they show where the
logic is, not the mapped ASAP7 count. The RTL is the one whose ``make synth``
gave 116,118 and 118,931 cells at the full size and 103,739 at the layout
size. Each of the four walkers has its own ``kh_ptrwalk_walker`` and
``kh_ptrwalk_list``, and the range covers the four copies.

.. list-table::
   :header-rows: 1
   :widths: 20 11 9 11 9 40

   * - Module
     - Cells, full
     - Flops, full
     - Cells, layout
     - Flops, layout
     - What it holds
   * - ``kh_ptrwalk``
     - 3,770
     - 872
     - 3,770
     - 872
     - the R input register, the two segment output registers, the bind,
       event and AR registers and five 4-way arbiters
   * - ``kh_ptrwalk_list`` (each)
     - 17,465 to 17,509
     - 242
     - 17,135 to 17,538
     - 242
     - the fetch pointer and two group records in flops, four PRP and two SGL
       lane decoders of the R beat, and the steering of two seeds and four
       lanes into any of the 16 places of the entry queue (a 6-way select of
       107 bits for each place)
   * - ``kh_ptrwalk_walker`` (each)
     - 11,167 to 11,214
     - 2,714 to 2,717
     - 10,154 to 10,167
     - 2,714 to 2,717
     - the entry FIFO of 16 list entries of 107 bits (1,712 flops) with a
       16-way read select, the job (268 bits), the chunk header (137), the
       segment register (230), the current entry and the segment and chunk
       counters
   * - ``kh_ptrwalk_prp_lane`` (each of 16)
     - 52 to 63
     - 0
     - 52 to 63
     - 0
     - the queue place of one PRP lane
   * - ``kh_fifo`` (ready chunks, each)
     - 131
     - 74
     - 131
     - 74
     - two ready chunks from kh_media
   * - the whole unit
     - 120,049
     - 13,021
     - 114,973
     - 13,021
     -

About 70,000 of the cells are the four copies of the lane decoders and of the
steering into the entry queue, and about 20,000 are the entry flops with their
read selects. Only the width of ``cancel_i`` (512 or 32 tags) differs between
the two sizes.

The list entries now wait as raw R beats in one register file
(``kh_ptrwalk_rows``, 32 rows of 256 bits, six ``fakeregfile_32x46`` macros)
and reach each walker through a head queue of 2 entries, so the steering into
queue places, the per-walker lane decoders and the entry flops are gone. The
segment register of each walker no longer holds a copy of the chunk header
(doc/units/kh_ptrwalk.rst). The same Yosys run on that RTL gives:

.. list-table::
   :header-rows: 1
   :widths: 20 11 9 11 9 40

   * - Module
     - Cells, full
     - Flops, full
     - Cells, layout
     - Flops, layout
     - What it holds
   * - ``kh_ptrwalk``
     - 3,760
     - 872
     - 3,760
     - 872
     - as before
   * - ``kh_ptrwalk_rows``
     - 2,141
     - 120
     - 2,146
     - 120
     - the arrival decode of the R beat, the read arbiter, the two read
       stages (the picked 128-bit lane), the register file (its macros are
       counted apart)
   * - ``kh_ptrwalk_list`` (each)
     - 2,497 to 2,501
     - 310
     - 2,497 to 2,501
     - 310
     - the fetch pointer, two group records, the AR register, the 8 row
       records and the read pointer
   * - ``kh_ptrwalk_walker`` (each)
     - 5,347 to 5,489
     - 796 to 797
     - 4,360 to 4,393
     - 796 to 797
     - the job, the chunk header, the segment register without a header, the
       current entry and the segment and chunk counters
   * - ``kh_fifo`` (head queue, each)
     - 347
     - 218
     - 347
     - 218
     - two list entries of 107 bits
   * - the whole unit
     - 40,108
     - 6,611
     - 36,037
     - 6,611
     -

``make synth SYNTH_TOPS=kh_ptrwalk KH_BUILD=small NUM_CORES=1`` on that RTL
(digest ``45a9bef73ca5``, which differs from the committed RTL only in two
comments and in the code of one walker state, ABC speed script, 999 s of
synthesis on a machine with a load average of about 29 on 8 cores) gave the
layout-size row below, and ``make synth SYNTH_TOPS=kh_ptrwalk NUM_CORES=1`` on
the same RTL (556 s) the full-size row, each timed alone with the port
budget.

==============  ======  ======  ========================  ========  ========  =======  ============
Unit, size      Cells   Flops   Macros                    WNS (ps)  TNS (ps)  Failing  Flop to flop
                                                                              ends     WNS (ps)
==============  ======  ======  ========================  ========  ========  =======  ============
``kh_ptrwalk``  41,204  6,246   6 ``fakeregfile_32x46``   -147.9    -936.5    11       317.7
layout
``kh_ptrwalk``  44,938  6,246   6 ``fakeregfile_32x46``   -90.8     -600.2    11       276.6
full
==============  ======  ======  ========================  ========  ========  =======  ============

That is 60% fewer cells than the 103,739 of the layout size before, and 61% fewer
than the 116,118 of the full size, but still above the 30,000 of one layout
(doc/known_issues.rst). The area is 6,178.2 um2 at the layout size and 6,479.1
um2 at the full size, of which the macros take 494.5 um2. Of the ten worst of the eleven failing
ends, which the summary lists, eight run from ``pm_ctl_i`` (the drain) through
the abort of a walker and the pop of its head entry to ``held_q``, and two
from ``clr_i`` to ``rel_wr_ready_o`` and ``rel_rd_ready_o``, as before. The worst path between flops is the page frame
increment of a walker (``cur_pfn_q`` to ``cur_pfn_next_q``).

Registers and chunk gate of kh_ptrwalk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three registers that only repeated another register were removed, and the
drain was registered where it enters the unit (doc/units/kh_ptrwalk.rst). A
list unit now offers its AR straight from its fetch pointer into the AR stage
of kh_ptrwalk, and a walker offers its segment straight from its walk state
into the output register of its channel. The chunk gate then got the entry
queues of 64 places per walker in one register file, the read-ahead at the
gate and the byte count in list order. No other table of the unit has more
than 16 entries (the row records and the group records are per walker and
read in every cycle), so nothing else moved into a RAM wrapper. The figures
below come from ``make synth SYNTH_TOPS=kh_ptrwalk KH_BUILD=small
NUM_CORES=1`` (ABC speed script), each on a snapshot of the RTL of its row,
and from the hierarchical run of ``syn/hier_stat.tcl`` with ``-D
KH_SMALL_BUILD``, whose cells are Yosys's generic gates.

=========================  =======  ======  ===========================  ========  =======  ============
RTL                        Cells    Flops   Macros                       WNS (ps)  Failing  Flop to flop
                                                                                   ends     WNS (ps)
=========================  =======  ======  ===========================  ========  =======  ============
before                     41,204   6,246   6 ``fakeregfile_32x46``      -147.9    11       317.7
registers removed          40,173   5,570   6 ``fakeregfile_32x46``      -112.0    2        321.5
chunk gate and queues      43,920   5,925   6 ``fakeregfile_32x46``,     -69.6     2        157.9
                                            4 ``fakeregfile_128x64``
=========================  =======  ======  ===========================  ========  =======  ============

The first row is the run described above. The second run took 199 s of
synthesis (RTL digest ``5648820f80ea``) and the third 360 s (``0251c825eb95``).
In both, the two failing ends are ``clr_i`` to ``rel_wr_ready_o`` and
``rel_rd_ready_o``, port to port through one inverter, and no path from
``pm_ctl_i`` is among the worst any more. The area of the third is 7,448.3 um2,
of which the macros take 1,595.2 um2. Its worst path between flops runs from
the R input register through the arrival decode and the byte count in list
order to ``held_q``.

================================  ===============  ===============  ===============
Module (layout size, generic)     Before           Registers        Chunk gate
                                                   removed          and queues
================================  ===============  ===============  ===============
``kh_ptrwalk`` (own logic)        3,760 / 872      3,763 / 873      3,775 / 873
``kh_ptrwalk_rows``               2,183 / 124      2,215 / 124      2,222 / 124
``kh_ptrwalk_queue``              none             none             709 / 84
``kh_ptrwalk_walker`` (4, own)    17,550 / 3,187   17,212 / 2,808   17,675 / 2,832
``kh_ptrwalk_list`` (4, with      10,520 / 1,240   10,611 / 964     13,236 / 1,164
its PRP lanes)
``kh_fifo`` (4 head, 4 ready)     1,912 / 1,168    1,912 / 1,168    1,912 / 1,168
round-robin arbiters              155 / 20         155 / 20         155 / 20
the whole unit                    36,080 / 6,611   35,868 / 5,957   39,684 / 6,265
================================  ===============  ===============  ===============

Each cell gives generic cells and flops. The AR register of each list unit
was 276 flops of the four, and the segment register of each walker 95 flops
of each, but the selects in front of the output registers stayed, so the
generic cells fell by only 212. The chunk gate added about 650 cells to each
list unit (the two byte counts of a group that returns first, the cut of a
group at the places left and the row check at issue), and the queue module
709.
The four walkers' own logic, about 17,500 generic cells, is still the
largest part: the job (268 bits), the chunk header, the current entry and
the segment, chunk and byte counters, all read in every cycle. The unit is
still about 14,000 cells above the 30,000 of one layout.

BAR0 intake of kh_regs
~~~~~~~~~~~~~~~~~~~~~~

The two failing paths of the whole design ended at BAR0 readies that the
burst engine of kh_regs drove from its inputs. Each request channel (AW, AR
and W) now enters kh_regs through a skid buffer (doc/units/kh_regs.rst), so
``s_bar_awready_o``, ``s_bar_wready_o`` and ``s_bar_arready_o`` come from
flops of kh_regs. The read ports toward kh_cpl (``cq_rd`` and ``sqhd``) and
the doorbell wakes were left as they were.

``make synth SYNTH_TOPS=kh_regs ABC_AREA=1 NUM_CORES=1`` on the changed RTL
(digest ``184a0c42d017``) gave the figures below in 2,388 s, on a machine
with a load average of about 20 on 8 cores. An earlier run on RTL that
differed only in a simulation assertion gave the same netlist in 815 s.

==============  ============  ======  ======  ==========  ========  ========  =======  ============
Unit            Cells         Flops   Macros  Area (um2)  WNS (ps)  TNS (ps)  Failing  Flop to flop
                                                                              ends     WNS (ps)
==============  ============  ======  ======  ==========  ========  ========  =======  ============
``kh_regs``     163,139       15,746  0       19,799      -206.5    -5,751.1  50       902.9
==============  ============  ======  ======  ==========  ========  ========  =======  ============

No input of kh_regs reaches ``bar_rsp_o`` any more. Every BAR0 response
output, the three readies included, starts at a flop, with at least 959 ps
of slack. A separate OpenSTA query of the same netlist and constraints (not
part of ``make synth``) finds only the paths below from an input port to an
output port, and the first three rows hold all 50 failing ends.

=====================  ======================================  ========  =====
Start                  End                                     WNS (ps)  Ends
=====================  ======================================  ========  =====
``clr_i``              ``sq_db_o``, ``cq_db_o``                -206.5    2
``sqhd_qid_i``         ``sqhd_o``                              -153.1    16
``cq_rd_qid_i``        ``cq_rd_head_o``, ``cq_rd_tail_o``      -136.0    32
``clr_i``              ``msix_req_o`` (valid)                  209.8     1
=====================  ======================================  ========  =====

The doorbell wakes depend on ``clr_i`` because the engine takes no beat in a
clear, and the wake is the accepted doorbell of that cycle. At the top,
``clr_i`` comes from the ``clr_q`` flop of kh_pm and the wakes end at the
clock-enable flops of kh_pm, so the path runs between flops there. The read
ports toward kh_cpl are still 129-way selects from a port to a port (see
doc/known_issues.rst). The worst path between flops runs from the beat
address of the burst engine to a CQ room flag.

Units alone with the split budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ABC_AREA=1 make synth SYNTH_TOPS='<the twelve units>' KH_BUILD=small
NUM_CORES=1 SYNTH_JOBS=2`` times every unit alone at the layout size with the
port budgets of "Constraints" (RTL digest ``f38a6ffa94a7``, ABC area script,
before placement):

============  ========  =========  ======  ====================================
Unit          Cells     WNS (ps)   Ends    Worst path
============  ========  =========  ======  ====================================
kh_pm         806       183.2      0       flop to ``pm_ctl_o``
kh_irq        8,895     235.1      0       ``msix_enable_i`` to
                                           ``msix_valid_o``
kh_regs       17,170    81.2       0       ``msix_rsp_i`` to ``sq_db_o``
kh_pi         27,289    137.0      0       ``rd_beat_valid_i`` to
                                           ``rd_beat_ready_o``
kh_sqarb      22,528    260.3      0       ``sq_ret_i`` to a flop
kh_dmawr      31,314    171.6      0       ``seg_i`` to ``seg_ready_o``
kh_cpl        23,858    194.1      0       ``axi_wr_rsp_i`` to a flop
kh_buf        34,477    77.0       0       ``clr_i`` to ``p0_end_fill_o``
kh_media      57,393    -305.4     213     ``rd_chunk_room_i`` to flops
kh_ptrwalk    50,005    32.8       0       ``clr_i`` to ``rd_chunk_room_o``
kh_dmard      59,915    199.6      0       ``clr_i`` to a register file
                                           address
kh_cmdctx     63,472    252.5      0       ``tag_ret_i`` to a flop
============  ========  =========  ======  ====================================

Every unit but kh_media meets its budgets. In kh_media the room vector of
kh_ptrwalk (``rd_chunk_room_i``) reaches flops after 1,659 ps, and also
reaches ``busy_o`` (824 ps). While the vector followed ``clr_i`` inside
kh_ptrwalk (280 ps), no split of that interface served both. The vector now
comes from the count flops of each walker's hold FIFO, so the interface is
split 85% and 15%. Run again with that split on commit 3fa2dcd
(``ABC_AREA=1 make synth SYNTH_TOPS="kh_media kh_ptrwalk" KH_BUILD=small
NUM_CORES=1``), kh_ptrwalk keeps 17.0 ps on the count flops to
``rd_chunk_room_o`` (50,018 cells), and kh_media (56,454 cells) no longer
misses on ``rd_chunk_room_i`` but misses by 206.3 ps on 12 ends between its
own flops, from the context of its slot allocator (``u_ops.alloc_ctx_o``) to
``media_room_o`` and the context counts of ``u_ctx``. With the speed script
the same path meets the clock in the stitched run at the full size. kh_media
is not laid out.

Reset bypass check
~~~~~~~~~~~~~~~~~~

``make synth SYNTH_TOPS=kh_rst_sync NUM_CORES=1`` passes on this RTL with 7
cells and 2 flops, and its summary reads ``reset bypass OR2x2_ASAP7_75t_R
u_bypass_or of flop sync_q[1]$_DFF_PN0_ and AND2x2_ASAP7_75t_R u_bypass_and
of rst_ni and test_en_i``. The same command fails on two copies of the tree
with deliberate faults in ``kh_rst_sync``:

====================================  =======================================
Copy                                  Message of the check
====================================  =======================================
the multiplexer                       net rst_no is driven by
``test_en_i ? rst_ni : sync_q[1]``    AO21x2_ASAP7_75t_R _6_, not by an OR2
the OR fed from ``sync_q[0]``         flop sync_q[0]$_DFF_PN0_ is not loaded
                                      from a first flop
====================================  =======================================

The glue of ``kh_nvme`` at the layout size, mapped by ``syn/glue.tcl``
outside ``make synth`` and read by OpenSTA with the units as black boxes,
also passes (``u_rst_sync.u_bypass_or`` and ``u_rst_sync.u_bypass_and``).
The stitched ``make synth`` has not been run with the check.

Not run
~~~~~~~

* The stitched run has been repeated on the RTL of this release at the
  layout size only (see "Whole design").
* The lean build was not synthesized.
* The ABC speed script was not timed again on any unit.
* The top-level test of ``make gates`` has not run to the end on a netlist
  of the whole design, and neither check has run at the full size (see
  "Gate-level runs").

Place and route
~~~~~~~~~~~~~~~

The layouts of this section with the split port budgets of "Constraints"
were run one at a time with ``NUM_CORES=3`` on the RTL and SDC of commit
2fbc940, on a machine shared with test builds.

===============================  ============  ============  ============
Figure                           kh_irq        kh_regs       kh_pm
===============================  ============  ============  ============
``PNR_TOP``                      kh_irq        kh_regs       kh_pm
``KH_BUILD``                     small         small         default
standard cells                   9,693         19,490        1,028
core area                        3,190.4 um2   5,776.7 um2   231.9 um2
utilization                      42.6%         43.2%         49.1%
router DRC violations            0             0             0
setup slack, WC                  130.3 ps      103.9 ps      103.6 ps
hold slack, WC                   38.9 ps       33.9 ps       40.0 ps
setup slack, BC                  283.6 ps      269.7 ps      279.1 ps
hold slack, BC                   17.1 ps       19.0 ps       19.0 ps
signal ports, all with minimum   403           1,510         146
and maximum delay
run time of the flow             1,260 s       2,003 s       168 s
===============================  ============  ============  ============

The command was ``make pnr PNR_TOP=<unit> KH_BUILD=<build> NUM_CORES=3``,
and all three pass every check. The worst setup path at WC of kh_irq runs
from ``msix_func_mask_i`` to ``msix_valid_o``, both ports of the block at
40%, that of kh_regs from ``msix_rsp_i`` to the doorbell wake ``sq_db_o``,
and that of kh_pm from its state flops to ``pm_ctl_o``, which has 20% of the
period under the new budget where it had 60%. The worst hold path at BC of
kh_regs runs from ``cq_tail_wr_i`` to a flop.

The runs below used the earlier budget of 40% of the period on every port of
every unit, under which two units that pass alone can need up to 120% of the
period on a path between them.

``make pnr PNR_TOP=kh_pm NUM_CORES=2`` passes every check on the RTL of this
release, whose kh_pm is unchanged by the storage work. Its first run, with
the port delays referenced to the clock pin, routed without a DRC violation
but ended with hold slack of -2.2 ps at WC and -3.1 ps at BC, because the
routed wires took back what the repair had gained on estimated parasitics.
``syn/config.mk`` now sets ``HOLD_SLACK_MARGIN`` to 20 ps, and the second run
passed:

===============================  ==============
Figure                           kh_pm
===============================  ==============
standard cells                   1,027
core area                        231.9 um2
utilization                      49.0%
router DRC violations            0
setup slack, WC                  747.9 ps
hold slack, WC                   39.6 ps
setup slack, BC                  1,026.5 ps
hold slack, BC                   17.1 ps
signal ports, all with minimum   146
and maximum delay
run time                         285 s
===============================  ==============

``make pnr PNR_TOP=kh_pi KH_BUILD=small NUM_CORES=3`` passes every check on the RTL of this release, whose kh_pi
is also unchanged, with ``CORE_UTILIZATION`` at 25 and ``PLACE_DENSITY`` at 0.45. ``syn/config.mk`` now sets
these two values for kh_pi alone, because at 40 and 0.55 its detailed routing had not converged after 1 h 48 min.
The run took 12,058 s, of which detailed routing took about 2 h 20 min (6,227 violations after its first pass, 834,
555 and then none), on a machine shared with up to eight test builds for most of it.

===============================  ==============
Figure                           kh_pi
===============================  ==============
standard cells                   26,455
core area                        13,379.1 um2
utilization                      26.3%
router DRC violations            0
setup slack, WC                  30.6 ps
hold slack, WC                   39.4 ps
setup slack, BC                  238.1 ps
hold slack, BC                   19.2 ps
signal ports, all with minimum   1,104
and maximum delay
run time                         12,058 s
===============================  ==============

``make pnr PNR_TOP=kh_regs KH_BUILD=small NUM_CORES=3`` passes every check on the RTL at the start of this
release's changes, with the default utilization and density. Since that run kh_regs has gained one output, the
report of a CQ head doorbell toward kh_sqarb (the doorbell decode delayed by two registers), which has not
been laid out.
Detailed routing took most of the 6,078 s, on a machine shared with test builds and a whole-design synthesis.

===============================  ==============
Figure                           kh_regs
===============================  ==============
standard cells                   19,301
core area                        5,735.8 um2
utilization                      43.2%
router DRC violations            0
setup slack, WC                  22.9 ps
hold slack, WC                   35.5 ps
setup slack, BC                  234.5 ps
hold slack, BC                   20.2 ps
signal ports, all with minimum   1,485
and maximum delay
run time                         6,078 s
===============================  ==============

``make pnr PNR_TOP=kh_irq KH_BUILD=small NUM_CORES=3`` passes every check on the RTL of this release, whose
kh_irq now takes the ring control of its message queue from ``kh_fifo_ctrl``. The run took 3,562 s on a machine
shared with a CI run and test builds.

===============================  ==============
Figure                           kh_irq
===============================  ==============
standard cells                   9,725
core area                        3,190.4 um2
utilization                      42.7%
router DRC violations            0
setup slack, WC                  137.0 ps
hold slack, WC                   38.8 ps
setup slack, BC                  286.8 ps
hold slack, BC                   14.9 ps
signal ports, all with minimum   403
and maximum delay
run time                         3,562 s
===============================  ==============

The figures below, for kh_pm and kh_irq, are older and kept for comparison. Two units have been placed and routed with the checks of ``syn/pnr.sh`` as
they are now, each on a copy of the RTL of the previous landing (digest
``1c4f37a34221``), with ``NUM_CORES=2`` on a machine with a load average of
10 to 40 on 8 cores. Both pass every check.

===============================  ==============  ==============
Figure                           kh_pm           kh_irq
===============================  ==============  ==============
``PNR_TOP``                      kh_pm           kh_irq
``KH_BUILD``                     default         small
size                             full            layout
standard cells                   1,091           10,224
core area                        221.3 um2       2,895.6 um2
utilization                      51.4%           46.3%
router DRC violations            0               0
setup slack, WC                  764.1 ps        25.7 ps
hold slack, WC                   9.3 ps          70.0 ps
setup slack, BC                  1,043.4 ps      236.2 ps
hold slack, BC                   1.1 ps          17.7 ps
signal ports, all with minimum   146             402
and maximum delay
run time                         928 s           7,989 s
===============================  ==============  ==============

Most of the run time of kh_irq went into detailed routing (1,962 violations
after the first pass, none after the last), on a machine shared with other
builds. ``make pnr PNR_TOP=kh_pi KH_BUILD=small`` (24,681 cells after
synthesis) was started and stopped unfinished in detailed routing, so it has
no result. Both passing layouts were made with the port delays referenced to
the clock port, before the reference pin described under "Constraints", and
kh_irq has changed since (the mask gate, the stale marks of its message queue
and the clear rule of its table port). Its layout was started again on the
RTL of this release and stopped in detailed routing to free memory, so the
figures above are those of the older RTL.

A first ``make pnr PNR_TOP=kh_sqarb KH_BUILD=small``, with the port delays
referenced to the clock port, failed in clock tree synthesis: the hold
repair found 3,232 failing ends (worst -312.6 ps) and stopped at its buffer
limit after 4,720 buffers, with -30.1 ps left. With the reference pin, four
units were then run at the layout size, each with ``NUM_CORES=2``, side by
side on a machine with a load average of 20 to 60 on 8 cores and 24 GB of
memory. None reached the end of detailed routing, so none has a result of
``syn/pnr.sh``. The figures after global routing come from the flow's own
report (``5_global_route.rpt``, slow corner, parasitics estimated from the
global routes, not extracted). They are not sign-off figures, and the fast
corner was not timed.

.. list-table::
   :header-rows: 1
   :widths: 14 12 10 12 12 40

   * - Unit
     - Instances placed
     - Hold buffers
     - Setup slack, WC
     - Hold slack, WC
     - How the run ended
   * - kh_sqarb
     - 23,083
     - 40
     - 133.5 ps
     - 9.7 ps
     - stopped after 1 h 46 min of detailed routing (first pass 70% done, 1,786 violations)
   * - kh_pi
     - 24,632
     - 0
     - 47.5 ps
     - 32.7 ps
     - stopped after 1 h 48 min of detailed routing (first pass 70% done, 2,532 violations)
   * - kh_dmawr
     - 28,669
     - 1
     - 14.3 ps
     - 10.4 ps
     - killed by the kernel's out-of-memory handler after 42 min of detailed routing
   * - kh_regs
     - 16,671
     - 0
     - 13.0 ps
     - 18.5 ps
     - killed by the kernel's out-of-memory handler after 1 h 11 min of detailed routing (first pass 80% done,
       2,137 violations)

kh_sqarb needed 40 hold buffers for 78 failing ends where it had needed
4,720. The detailed router took 5.8 to 7.7 GB per unit, so two or three at a
time filled the memory beside the test builds. kh_regs was run on the RTL
before the discard of held BAR0 beats at an FLR clear, and the other three
on RTL that has not changed since.

No other unit has been laid out. At the layout size, ``make synth
KH_BUILD=small`` on the same RTL gives these units, each timed alone with
the port budget:

============  ========  ==============================================
Unit          Cells     Slack alone at WC
============  ========  ==============================================
kh_sqarb      21,569    142.6 ps
kh_pi         24,681    43.0 ps
kh_dmawr      28,420    82.3 ps
kh_regs       13,895    -149.2 ps (BAR0 paths, before the intake skids)
kh_media      56,995    -251.3 ps (``cancel_i`` and ``pm_ctl_i`` to its
                        readies and ``busy_o``)
kh_cpl        61,793    50.3 ps
kh_cmdctx     73,234    163.0 ps
kh_dmard      103,691   210.7 ps
kh_ptrwalk    103,739   -245.5 ps (``pm_ctl_i`` to the walkers)
kh_buf        130,598   -150.1 ps (``clr_i`` to ``slot_req_ready_o``)
============  ========  ==============================================

So kh_sqarb, kh_pi, kh_dmawr and kh_regs are within the size of one layout,
and the six largest units are not, even at the layout size. kh_ptrwalk has since
moved its list entries into a register file and is 43,920 cells at the
layout size with the entry queues of its chunk gate (see "Registers and chunk
gate of kh_ptrwalk"). The whole
design at the layout size (631,742 cells) has no layout.

Gate-level runs
~~~~~~~~~~~~~~~

Both checks were run on the stitched netlist of the layout size from the
run on commit 5692e07 (RTL digest ``ab8c0c5fab25``) under "Whole design":
the glue and the twelve unit netlists, 393,501 standard cells and 81 RAM
macros. The commands were ``make gates KH_BUILD=small
BUILD_DIR=build/small GATES_CHECKS=reset`` and, at the same time, the same
with ``GATES_CHECKS=test KH_BUILD_JOBS=5 GATES_MIN_MEMORY=4`` (run twice),
on 8 cores shared with other builds and a layout run. Every run was watched by a memory guard outside the script that stops a
run when the machine's available memory falls under 4 GB.

==================  ===========  =============================================
Check               Result       Time and notes
==================  ===========  =============================================
``reset`` (Icarus)  passed       The netlist compiled in 37 s and the
                                 simulation ran in 47 s. After 8 cycles from
                                 unknown values 22 control outputs and every
                                 bit of ``pm_clk_en_o`` were unknown. Every
                                 control output was known after 16 cycles in
                                 reset and in every cycle from the 8th to the
                                 2,000th after it. At most 1,030 of the 1,088
                                 payload bits stayed unknown. The memory of
                                 the simulation was not measured.
``test`` (io_basic  not run      Two builds were stopped by the outside
in Verilator)                    memory guard in the Verilator conversion,
                                 the first after 3 minutes at 7.9 GB, when
                                 the machine's available memory fell to
                                 2 GB, and the second, run alone, after 7
                                 minutes at 8.7 GB, when it fell to 3 GB.
                                 No C++ was written, so the test has no
                                 result on this netlist.
==================  ===========  =============================================

In this RTL both walk order pushes of kh_cmdctx_retire are gated by
``s2_valid_q``, which keeps the unknown tag of the unreset ``s2_op_q`` away
from the select of ``inflight_q`` that failed the check before (see "Checks
on the netlist of digest cb1520afbbb0").
The full size and the lean build were not synthesized on this RTL, so
neither check has run on them.

Gate-level test on the netlist of digest cb1520afbbb0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Verilator build with the cells renamed in groups of 1,000 was first
tried on the stitched netlist of the layout size from the run under "Whole
design" (RTL digest ``cb1520afbbb0``, 416,790 standard cells and 52 RAM
macros). That RTL predates the fix in kh_cmdctx_retire, and the run is only
a trial of the build. The conversion was started by the test check of
``dv/gates/run_gates.sh`` with ``KH_BUILD=small``, ``GATES_DIR`` set to the
netlist folder, ``KH_BUILD_JOBS=4`` and ``GATES_MIN_MEMORY=4``, on 8 cores
shared with other builds (a load average of 15 to 43). A memory guard
outside the script stopped the script during the conversion, when the
machine's available memory fell to 3 GB for a moment, but the conversion
itself ran on to the end. The compilation and ``io_basic`` were then run by
hand with the commands and arguments of the script, the compilation in a
folder in memory because the disk was full at the time.

==========================  ==============================================
Step                        Result
==========================  ==============================================
renaming                    471 cell models for the 72 cell types
                            other than the clock gate (445 for the 70 of
                            the netlist of commit 5692e07)
conversion                  478 s of wall time, 436 s on the CPU, largest
                            process 9.2 GB, 40.5 s of it in the inlining
                            step, 226 MB of C++ in 193 files
compilation                 896 s with 4 jobs, largest process 0.6 GB,
                            including two precompiled headers of 168 MB
``io_basic``, seed 1        passed, 339,897 cycles in 67 s, 63 MB
==========================  ==============================================

The first compilation stopped when the precompiled header could not be
written for lack of disk space, and the time above is that of the second.
Every file includes the root header of the netlist (17 MB), so the
precompiled header saves much of the compiler's time. Without it, the first
27 files of the netlist took 7 minutes with 4 jobs, against about 45 in the
first 2.5 minutes with it, on the same shared machine.

Checks on the netlist of digest cb1520afbbb0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the fix in kh_cmdctx_retire, both checks were run on the stitched
netlist of the layout size from the run under "Whole design" (RTL digest
``cb1520afbbb0``): the glue and the
twelve unit netlists, 416,790 standard cells of 73 types and 52 RAM macros.
The commands were ``make gates KH_BUILD=small GATES_CHECKS=reset
GATES_DIR=<build>/synth/kh_nvme_small`` and the same with
``GATES_CHECKS=test`` and ``KH_BUILD_JOBS=4``, both with
``GATES_MIN_MEMORY=5``, on 8 cores shared with other builds (a load average
of 25 to 34).

==================  ===========  =============================================
Check               Result       Time and notes
==================  ===========  =============================================
``reset`` (Icarus)  failed       The netlist compiled in about 1 minute,
                                 and the simulation held 1.6 GB. After 8
                                 cycles from unknown values
                                 every control output was unknown, and after
                                 16 cycles in reset every one was known.
                                 From the 8th cycle after reset
                                 ``m_host_arvalid_o``, ``s_msts_tready_o``
                                 and 7 of the 10 bits of ``pm_clk_en_o`` were
                                 unknown, and by the 11th also
                                 ``m_host_awvalid_o``, ``m_host_wvalid_o``,
                                 ``m_mreq_tvalid_o``, ``s_buf_awready_o``,
                                 ``s_buf_arready_o`` and ``s_buf_rvalid_o``.
                                 The simulation was stopped about 1,000
                                 cycles after reset, 9 minutes after it
                                 started, when the machine's available memory
                                 fell to 4 GB, so the count of unknown
                                 payload bits was not printed.
``test`` (io_basic  not run      Three Verilator builds were started, and
in Verilator)                    none reached the C++ compiler (see below).
==================  ===========  =============================================

The unknown values after reset were traced with probes that are not part of
``make gates``: the same netlist in Icarus, with every port of every unit
checked in each cycle, and a dump of kh_cmdctx around the first failure. The
first control port of a unit to become unknown is ``busy_o`` of kh_cmdctx,
in the 3rd cycle after reset, together with ``seg_ready_o`` of kh_dmawr,
which was not traced further. In the next cycle the clock enables of kh_pm
follow, and the clock gates then pass an unknown clock to the gated units,
which spreads the unknown values through most of the design by the 11th
cycle. In kh_cmdctx the flops ``queued_q`` and the head valid of
``u_walk_order`` in kh_cmdctx_retire take an unknown value at the 3rd clock
edge after reset, although both are reset. Every unknown input of their
next-state logic at that edge is a data flop without reset: ``s2_op_q``
(its tag and kind) and ``s2_ent_q``. ``wq_push`` is formed from
``s2_wr_mark``, which reads ``inflight_q[s2_op_q.tag]`` and the kind of
``s2_op_q`` but not ``s2_valid_q``. In the RTL ``inflight_q`` is all zero
after reset, so the push is 0 for any tag. The netlist builds that 32-way
select in an OR-AND form (``OA211x2`` cells with the tag decode in the OR
term), which gives an unknown output for an unknown tag even when every
entry is 0. As far as it was traced, the failure therefore comes from the
pessimism of unknown values in the gate models rather than from a fault of
the function, but the check fails all the same. Gating the push with
``s2_valid_q`` in the RTL would keep the unknown tag out, which has not been
done or tried.

The first build of the test read the units with shared cell models and
left every module to Verilator's inlining. It was stopped after 33 minutes
of wall time, 13.0 minutes of it on the CPU, still in the conversion at a
steady 4.1 GB, to give its processor time to the second. The second kept
each unit apart with a ``no_inline`` configuration, which is not kept, and
was stopped by the memory guard after 31 minutes (about 14 minutes on the
CPU), also at 4.1 GB, when other jobs, one of them the kh_buf trial below,
brought the machine's available memory down to 4 GB. Stack samples of both processes were taken with gdb, and every
sample fell on one instruction of a loop that walks a linked list. Samples
of a conversion of the kh_buf netlist alone fell on the same instruction
from its 31st to its 395th second, and its statistics give 375 s of its
524 s to the inlining step. These
measurements led to cell names of their own for each unit, and later to the
groups described under "Gate-level checks".

The third build used those names. It was stopped by the memory guard after
6.5 minutes of wall time, at 4.2 GB, when other jobs brought the machine's
available memory under 5 GB. At 3.5 minutes of CPU time it was still in
the same loop of the inlining step. No build has reached the C++ compiler,
so the time and memory of the compilation, the speed of the netlist in
Verilator and the result of ``io_basic`` on it were not known then. The
groups of 1,000 instances per cell type replaced the per-unit names after
this run.

Earlier gate-level runs
~~~~~~~~~~~~~~~~~~~~~~~

Before the tables moved into register files and RAMs, both checks of
``make gates`` were started on the stitched netlist of the layout size, from
``make synth KH_BUILD=small`` on the RTL with the digest ``1c4f37a34221``: the glue and the twelve unit netlists, 631,698
standard cells and 44 RAM macros. The command was ``make gates
KH_BUILD=small GATES_DIR=<build>/synth/kh_nvme_small``, with the output in
the build folder of its own checkout, on 8 cores with a load average of
about 17.

==================  ===========  =============================================
Check               Result       Time and notes
==================  ===========  =============================================
``reset`` (Icarus)  passed       483 s in all, of which the simulation took
                                 309 s. After 8 cycles from unknown values
                                 every control output was unknown except
                                 ``s_bar_awready_o``, ``s_bar_arready_o`` and
                                 ``s_buf_wready_o``. All were known after 16
                                 cycles in reset and in every cycle from the
                                 8th to the 2,000th after it. At most 1,030
                                 of the 1,088 payload bits stayed unknown.
``test`` (io_basic  not run to   stopped after 910 s, 419 s of it on the
in Verilator)       the end      CPU, still in Verilator's conversion of
                                 the netlist, with 6.4 GB resident and no
                                 C++ written, to free memory for other
                                 work on the machine
==================  ===========  =============================================

The gate-level test has not been run to the end, because building the
netlist alone takes hours. A separate trial converted the kh_buf netlist
(130,598 cells, about a fifth of the design) with the Verilator options of
``make gates`` in 1,522 s and 2.9 GB, and wrote 161 MB of C++ that was not
compiled. Another built the kh_regs
netlist (13,895 cells, 17 MB of C++) in 217 s, of which the C++ compiler took
181 s with 2 jobs. By these measures the whole netlist is estimated to need
several hours of conversion and compilation before its first cycle, and
``io_basic`` then runs 326,784 cycles (its length at RTL). How fast the
netlist simulates in Verilator has not been measured.

The test was started a second time on a stitched netlist of the layout size
(644,022 standard cells, units from RTL digest ``c0389e88d17d``), with cell
models that an earlier script of ``make gates`` translated from Liberty
(since replaced by the Yosys models). It wrote models of the 69 cell types
of the netlist, and its Icarus comparison found 0 of 3,337 known outputs
different from the PDK's models. The Verilator conversion was then stopped
by the memory guard, when the available memory of the machine fell to zero
beside the layout runs, so the test again has no result.

To show that the reset check fails on an unknown control output, it was run
on a copy of the same netlist with one deliberate fault: the flop of
``fw_quiesce_q`` in kh_pm with its reset pin tied high. That flop keeps its
value until firmware writes it, so ``pm_quiesce_ack_o`` stayed unknown in
every cycle after reset, the check failed, and ``make gates`` exited with an
error.

The PDK's cell models were first tried with throwaway testbenches on the
kh_pm netlist, where Verilator 5.052 simulated the asynchronous-reset flop
(``DFFASRHQNx1``) and the clock gate (``ICGx1``) correctly, UDP tables and
the delayed signals of the timing checks included.
