Synthesis and timing
====================

The design is synthesized for the ASAP7 PDK with the stock OpenROAD flow and
timed with OpenSTA at one clock, ``clk_i`` at 480 MHz (2.083 ns). One flow
configuration (``syn/config.mk``) and one constraint file
(``syn/kh_nvme.sdc``) serve the whole design and every unit. The top and the
build are picked by variables, so you synthesize a unit on its own simply by
naming it as the top.

The whole design is far past the 40,000 cells up to which the flow lays out a
block whole, so it is synthesized and timed before placement at the full
size, and laid out unit by unit at a reduced size (see "Layout size"). The
netlist of ``make synth`` is also simulated at gate level (``make gates``).

Running synthesis
-----------------

You need the OpenROAD flow scripts in ``FLOW_HOME``, with Yosys (and its
``read_slang`` frontend) and ``sta`` on your ``PATH``. Run::

    make synth SYNTH_JOBS=4 NUM_CORES=1
    make synth SYNTH_TOPS='kh_irq kh_buf'
    make synth KH_BUILD=lean SYNTH_JOBS=4 NUM_CORES=1

``make synth`` synthesizes and times the whole design, ``kh_nvme``, in the
default build. A flat run of the whole design does not finish in reasonable
time, so each of the twelve units is synthesized by the flow as its own top,
``SYNTH_JOBS`` at a time. The top level is then mapped with every unit left
as a black box (``syn/glue.tcl``), and OpenSTA links the glue and the twelve
unit netlists into one ``kh_nvme`` and times it in a single run at the slow
corner (``syn/stitch_report.tcl``). That run sees the clock gates of the top,
every path between units and every path inside them, so its figures are the
ones that count. The figures of a unit on its own depend on its port budget
(see "Constraints") and are only an estimate.

========================  ===================================================
Variable                  Use
========================  ===================================================
``SYNTH_TOPS``            tops to synthesize and time alone; the stitched
                          ``kh_nvme`` unless set
``KH_BUILD``              ``default``, ``lean`` (``-DKH_LEAN_BUILD``) or
                          ``small``, the layout size (``-DKH_SMALL_BUILD``)
``SYNTH_JOBS``            tops synthesized at a time, 1 unless set
``NUM_CORES``             cores of the flow for each top, 2 unless set
``KH_FLAT``               ``1`` synthesizes ``kh_nvme`` flat through the flow
``SYNTH_REUSE``           ``1`` skips the unit runs and stitches the unit
                          netlists already in the build folder
``ABC_AREA``              ``1`` maps with the ABC area script
``BUILD_DIR``             output folder, ``build`` unless set
========================  ===================================================

``SYNTH_REUSE=1`` is meant for a stitched run after you have synthesized one
unit again. The stitched summary then warns about every unit synthesized
from other RTL.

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
ideal clocks and no wire parasitics. Only data pins are timed. Recovery and
removal checks are switched off, because the reset network is not buffered
until placement. For the same reason the stitched timing takes the
synchronized reset ``rst_n`` as ideal, with no delay and a 20 ps slew at its
driver, because it reaches about 45,000 pins and is buffered as a tree at
placement. No other high-fanout net is treated this way, so a path through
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
does not finish in hours. ``summary.txt`` then names the RTL digest of that
netlist. This mode has not been run to the end, because the whole design is
too large for the flow at either size (see "Layout size").

The script then counts the router's DRC violations and times the routed
design at both corners (WC and BC) on the extracted parasitics, with
propagated clocks. ``summary.txt`` and ``timing_paths.txt`` in that folder
hold the figures, and ``flow.log`` the output of the flow.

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
-----------

The requirement allows a reduced size, or a layout unit by unit, past 40,000
cells. The full design has 730,643 cells in the stitched run, and about
30,000 cells route in an hour on the project's machines, with about 18 GB of
memory for 60,000 cells. The layout size below still has 393,582 cells when
stitched, because the data path keeps its 256-bit width and the buffer its
32 banks, so the whole design at that size is also beyond what the flow can
place and route on such a machine. The layouts are therefore made unit by
unit: a unit at the layout size when it is below about 30,000 cells there,
and kh_pm at the full size.

``KH_BUILD=small`` defines ``KH_SMALL_BUILD``, which selects ``KhCfgSmall``
in ``rtl/kh_pkg.sv``. It is the same RTL, the same configuration file and
the same SDC as the full design, with the configuration below. PI and SGL
are kept.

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
read returns. The walker count, the admin tags and ``fetch_max`` keep their
full values, and kh_ptrwalk keeps 8 rows of list data per walker at any
size.

You lint the layout size with ``make lint KH_BUILD=small``. The package's
field widths (``QidW``, ``TagW``, ``SlotW``) still cover the full size, so
at the layout size a field indexes a smaller table with its upper bits
unused. ``rtl/lint/verilator_small.vlt`` waives exactly those messages (an
index or an ``addr_i`` or ``gnt_idx_o`` connection wider than the table, and
the unused upper bits), and slang's ``port-width-trunc`` is switched off, in
this build only. These sites have not been reviewed one by one.

The top-level harness runs at the layout size when it is built with
``KH_SMALL_BUILD``. The only change it needs is the namespace count, which
sets how many namespace formats the firmware model writes and which
namespace IDs the reference model accepts. The tests that run at this size
are listed in doc/verification.rst.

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

The Yosys models were compared with the PDK's models in Icarus. The 72 cell
types of the layout-size netlist other than the clock gate were driven from
one random stream for 20,000 steps, and no output differed wherever the
PDK's model gave a known value, except that the Yosys model of
``DFFASRHQNx1_ASAP7_75t_R`` stays unknown at the start of the simulation
until its first input change (14 steps). The Yosys latch models behave the
same way in Icarus, which is a further reason for the reset check to keep
the PDK's models. The hand-written clock gate matched ``ICGx1_ASAP7_75t_R``
of the PDK in every one of 4,000 random steps. The netlist of ``kh_pm``
(``make synth SYNTH_TOPS=kh_pm KH_BUILD=small``, 686 cells) gave the same
outputs in every cycle with the PDK's models and with the Yosys models in
Icarus, from unknown state through reset and 3,000 cycles of random inputs,
and the same outputs again in Verilator in every cycle after reset. These
comparisons were made with probes that are not part of ``make gates``,
which does not repeat them.

Verilator converts the netlist with the cell modules and inlines every
cell. Before that, the script renames the cells of the netlist in groups:
the first ``GATES_GROUP`` instances of a cell type get the type with the
suffix ``_0`` (``AO21x1_ASAP7_75t_R_0``), the next ones ``_1``, and so on
over the glue and all twelve units, and one copy of the cell model is
written under each of these names. The clock gate keeps its name. This is
done because the time of the inlining step of Verilator 5.052 grows much
faster than the number of instances of one module, counted over the whole
design. One, two, four and eight copies of the kh_irq netlist (8,609 cells
each) under one top, sharing the cell models, took 0.6 s, 4.2 s, 9.9 s and
108.9 s in that step. With cell names of their own, the eight copies took
4.4 s there, and the whole conversion 70.3 s instead of 177.3 s, with a peak
of 1.5 GB in both cases. Names per unit are not enough for the whole
netlist, whose larger units hold over 60,000 cells each. These runs were
made on a loaded machine, so the times are rough.

The cells are not flattened by Yosys instead, because the flat netlist needs
about twice the memory in Verilator: the same eight copies took 113.5 s and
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
``ADDITIONAL_LEFS``,        the macros that ``kh_sram_sp`` and
``ADDITIONAL_LIBS``         ``kh_rf_1r1w`` can pick: ``fakeram7`` 256x256,
                            64x256, 2048x39, 256x32, 256x34 and 128x64, and
                            ``fakeregfile`` 32x46, 64x64 and 128x64
``CORNER``, ``CORNERS``     ``WC``, and ``WC BC`` with
                            ``WC_LIB_FILES`` and ``BC_LIB_FILES`` set to the
                            NLDM libraries plus the macros
``MACRO_PLACE_HALO``        ``2 2``
``GDS_ALLOW_EMPTY``         ``fake.*``, because the macros have no layout
``CORE_UTILIZATION``        40, and 25 for kh_pi
``PLACE_DENSITY``           0.55, and 0.45 for kh_pi
``HOLD_SLACK_MARGIN``       20 ps
==========================  ================================================

kh_pi gets a lower utilization and density because its 256-bit data paths
did not route at 40 and 0.55: detailed routing had not converged after
1 h 48 min. The hold repair runs at clock tree synthesis on estimated
parasitics, and the routed wires then take a few picoseconds of it back at
both corners, so it aims 20 ps above zero.

RAMs and clock gates reach the netlist through their wrappers. Under
``SYNTHESIS``, ``kh_sram_sp`` places an array of more than 4,096 bits in
fakeram7 macros and keeps smaller ones in flops, and ``kh_rf_1r1w`` maps a
table of more than 16 entries to the fakeregfile macro whose tiles take the
least area, and smaller ones to flops. ``kh_clk_gate`` instantiates
``ICGx1_ASAP7_75t_R``. The platform lists ICG cells as ``dont_use``, which
keeps Yosys and the resizer from inserting them. The stitched netlists hold
the 10 instantiated clock gates (see "Results").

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
used to place the split. The chunk room of kh_ptrwalk comes from the count
flops of each walker's hold FIFO, so it can leave kh_ptrwalk early. The
readies that the glue of ``kh_nvme`` gates with the clock enables
(``port_en``) and the wake terms that it combines pass one or two gates
between the units, and the host AXI multiplexers sit between the units and
the host ports. Those gates and the wires between units are not in any
unit's budget, so only the stitched run times them. ``syn/kh_nvme.sdc``
fails on a port that its table names and the unit lacks.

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

The constraint file holds exactly one timing exception:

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

Besides it, the file marks the two cells of the reset bypass ``dont_touch``
when the tool has that command (OpenROAD does, OpenSTA alone does not), so
that resizing cannot bring back the hazard of a multiplexer.

Results
-------

Each figure below is the newest run that measured it. A run names its make
target and the RTL it ran on: the digest that ``make synth`` prints, with
the commit whose ``rtl/`` gives that digest, or a commit alone. Where no
digest was recorded, the commit is the last one that changed ``rtl/``
before the figure was recorded. The RTL has changed since most of these
runs, and each section says which units. The lean build has never been
synthesized.

.. list-table::
   :header-rows: 1
   :widths: 28 32 22 18

   * - Figure
     - Value
     - Make target
     - RTL
   * - whole design, full size, before placement
     - 730,643 cells, 133.5 ps of setup slack at WC, no failing end
     - ``make synth SYNTH_JOBS=2 NUM_CORES=1``
     - commit f5555e8
   * - whole design, layout size, before placement
     - 393,582 cells, 187.8 ps of setup slack at WC, no failing end
     - ``make synth KH_BUILD=small SYNTH_JOBS=3 NUM_CORES=1``
     - commit 5692e07
   * - units alone, layout size, split port budgets
     - every unit meets its budgets but kh_media (-206.3 ps on 12 ends)
     - ``ABC_AREA=1 make synth SYNTH_TOPS=<unit> KH_BUILD=small NUM_CORES=1``
     - commit f9fea7a, and 3fa2dcd for kh_media and kh_ptrwalk
   * - layouts with the split port budgets
     - kh_irq and kh_regs (layout size) and kh_pm (full size) pass every check
     - ``make pnr``
     - commit 2fbc940
   * - gate-level reset check
     - passed on the layout-size netlist
     - ``make gates KH_BUILD=small GATES_CHECKS=reset``
     - commit 5692e07
   * - gate-level test (``io_basic``)
     - passed on the layout-size netlist, built by the script and compiled
       and run by hand
     - ``make gates KH_BUILD=small GATES_CHECKS=test``
     - digest ``cb1520afbbb0`` (commit 7c9cf47)
   * - reset bypass structure
     - passes on ``kh_rst_sync``, and fails on two copies with deliberate
       faults
     - ``make synth SYNTH_TOPS=kh_rst_sync NUM_CORES=1``
     - commit f9fea7a

Whole design at the full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_JOBS=2 NUM_CORES=1`` synthesized the twelve units apart
at the full size and timed the stitched design in one OpenSTA run, on commit
aaf9feb (RTL digest ``e0da47f524ab``), with the reset bypass check of
"Reset bypass". Only the ports of the block enter the stitched timing.

==============================  ======================
Figure (full size)              Value
==============================  ======================
cells                           661,854
flops                           77,934
clock gates                     10 ICG cells
RAM macros                      353
area (um2)                      328,049.4
area of macros (um2)            245,226.6
setup WNS at WC                 174.9 ps
setup TNS at WC                 0.0 ps
failing endpoints               0
worst path between flops        183.8 ps of slack
synthesis wall time             888 s
==============================  ======================

The worst path runs from ``msix_func_mask_i`` to ``msix_valid_o`` through
kh_irq, and the worst path between flops from ``r_q`` to ``held_q`` in
walker 0 of kh_ptrwalk. The reset bypass check passes on the stitched
netlist (``u_rst_sync.u_bypass_or`` of ``sync_q[1]``, and
``u_rst_sync.u_bypass_and`` of ``rst_ni`` and ``dft_test_en_i``). The units
of the run, with the ABC speed script:

============  ========  ======  ======  ==========
Unit          Cells     Flops   Macros  Area (um2)
============  ========  ======  ======  ==========
kh_regs       34,050    4,406   110     13,459.2
kh_sqarb      90,111    12,732  4       15,920.0
kh_cmdctx     113,931   17,820  74      42,193.4
kh_ptrwalk    47,012    5,929   10      7,740.4
kh_dmard      46,693    4,922   17      17,660.2
kh_dmawr      33,521    4,291   0       4,214.7
kh_buf        106,304   4,666   91      192,005.2
kh_pi         24,681    3,457   0       3,353.1
kh_media      72,202    7,144   13      12,278.8
kh_cpl        46,170    6,307   31      11,919.4
kh_irq        42,092    5,371   3       6,608.9
kh_pm         668       114     0       92.9
============  ========  ======  ======  ==========

Alone with its port budgets (see "Constraints"), kh_cmdctx misses by 36.9 ps
on 960 ends in this run, from ``tag_ret_i`` to the fence batch flops of its
tag pool. The stitched run, which times that path from the flop that drives
it, meets the clock with it.

Whole design at the layout size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth KH_BUILD=small SYNTH_JOBS=3 NUM_CORES=1`` was run on commit
5692e07 (digest ``ab8c0c5fab25``) for the gate-level checks. It took 1,307 s
of wall time on a machine with a load average of up to 43, and its largest
process held 1.8 GB.

==============================  ==============================================
Figure (layout size)            Value
==============================  ==============================================
cells                           393,582, of which 81 RAM macros
flops                           58,969
clock gates                     10 ICG cells
area                            95,362.5 um2, of which macros 43,042.3 um2
setup WNS at WC                 187.8 ps
failing endpoints               0
worst path between flops        320.2 ps of slack
==============================  ==============================================

The worst path ran from ``s_buf_wvalid_i`` to ``s_buf_wready_o``, which the
back-end slave has since removed by taking its W beats through a skid
buffer. The worst path between flops runs from ``r_q`` to ``held_q`` in
walker 0 of kh_ptrwalk. The unit figures of this run are not recorded here.
kh_buf, kh_cmdctx, kh_dmard, kh_media, kh_pm, kh_ptrwalk, kh_sqarb, the
common cells and the top level have changed since.

Units alone with the split budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ABC_AREA=1 make synth SYNTH_TOPS=<unit> KH_BUILD=small NUM_CORES=1`` times
a unit alone at the layout size with the port budgets of "Constraints" (ABC
area script, before placement), and the same command without ``ABC_AREA``
with the speed script. The table gives the newest run of each unit and the
commit it ran on. Every unit meets its budgets.

============  =======  ========  =========  ==========  ====================================
Unit          Commit   Cells     WNS (ps)   WNS speed   Worst path (area script)
============  =======  ========  =========  ==========  ====================================
kh_pm         f9fea7a  806       183.2      -           flop to ``pm_ctl_o``
kh_irq        f9fea7a  8,895     235.1      -           ``msix_enable_i`` to
                                                        ``msix_valid_o``
kh_regs       f9fea7a  17,170    81.2       -           ``msix_rsp_i`` to ``sq_db_o``
kh_pi         f9fea7a  27,289    137.0      -           ``rd_beat_valid_i`` to
                                                        ``rd_beat_ready_o``
kh_dmawr      f9fea7a  31,314    171.6      -           ``seg_i`` to ``seg_ready_o``
kh_cpl        f9fea7a  23,858    194.1      -           ``axi_wr_rsp_i`` to a flop
kh_ptrwalk    3fa2dcd  50,018    17.0       -           count flops of a walker's hold
                                                        FIFO to ``rd_chunk_room_o``
kh_sqarb      4b5e6aa  31,215    240.3      178.0       ``sq_cfg_i`` to the outstanding
                                                        counts
kh_buf        fc33a80  37,242    121.9      112.0       ``clr_i`` to ``p0_end_fill_o``
kh_media      477267c  31,295    163.7      150.5       not recorded
kh_cmdctx     a6236c9  63,331    217.5      -           not recorded
kh_dmard      1ee5b00  37,821    290.6      287.9       not recorded
============  =======  ========  =========  ==========  ====================================

With the speed script kh_sqarb has 32,457 cells, kh_buf 38,092, kh_media
28,947 and kh_dmard 37,745. kh_pm has changed since commit f9fea7a (every
clock requested in the first drain cycle), and kh_ptrwalk since commit
3fa2dcd (the list read that fails while an end mark waits). At the full size,
kh_dmard alone gives 46,693 cells and 306.5 ps with the speed script on
commit 1ee5b00.

Units alone with the 40% budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tables that are read one or two entries per cycle sit in ``kh_rf_1r1w``
and ``kh_sram_sp``: the pointer file of kh_regs, the per-tag state of
kh_cmdctx, the slot owners and crossbar storage of kh_buf, the per-burst
state of kh_dmard, the list rows of kh_ptrwalk and the staging and lists of
kh_cpl. kh_buf takes its banks and slots from ``kh_cfg_t``. The tables below
give the newest run of each unit alone with the ABC speed script at the
layout size, and the newest run of each unit at the full size, from ``make
synth SYNTH_TOPS=<unit> NUM_CORES=1`` (add ``KH_BUILD=small`` for the layout
size) or from the units of a stitched run. The notes name the runs that
mapped with the area script. Every slack here was measured under the
earlier budget of 40% on every port of every unit, so a path from an input
to an output of a unit had 20% of the period. The split budgets change these
port paths, and the table of "Units alone with the split budgets" times
them.

At the layout size:

.. list-table::
   :header-rows: 1
   :widths: 12 9 8 8 14 10 39

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - WNS (ps)
     - RTL and notes
   * - kh_regs
     - 17,142
     - 2,684
     - 0
     - 2,306.3
     - 37.7
     - digest ``cb1520afbbb0`` (commit 7c9cf47), unit of a stitched run, 35 s
   * - kh_buf
     - 35,761
     - 3,584
     - 33
     - 29,667
     - 64.3
     - digest ``dc5fe8243868`` (commit e2bd010); macros 25,510 um2
   * - kh_dmard
     - 61,548
     - 9,985
     - 11
     - 14,868.9
     - 30.5
     - digest ``cb1520afbbb0``, unit of a stitched run, 97 s
   * - kh_cmdctx
     - 63,008
     - 11,909
     - 21
     - not recorded
     - 217.2
     - commit 21f8133; flop to flop 979.8 ps
   * - kh_ptrwalk
     - 43,920
     - 5,925
     - 10
     - 7,448.3
     - -69.6
     - digest ``0251c825eb95`` (commit b07b0e5), 360 s; macros 1,595.2 um2;
       2 failing ends; flop to flop 157.9 ps
   * - kh_media
     - 56,623
     - 5,809
     - 1
     - 8,505.4
     - -329.5
     - digest ``cb1520afbbb0``, unit of a stitched run, 629 s
   * - kh_cpl
     - 25,012
     - 4,705
     - 4
     - 4,039.3
     - -153.2
     - digest ``cb1520afbbb0``, unit of a stitched run, 51 s
   * - kh_sqarb
     - 21,606
     - 4,356
     - 1
     - 4,630.4
     - 130.7
     - digest ``cb1520afbbb0``, unit of a stitched run, 112 s
   * - kh_irq
     - 8,609
     - 1,679
     - 0
     - 1,272.0
     - 187.4
     - digest ``cb1520afbbb0``, unit of a stitched run, 64 s
   * - kh_dmawr
     - 28,286
     - 3,875
     - 0
     - 3,614.6
     - 142.2
     - digest ``cb1520afbbb0``, unit of a stitched run, 261 s
   * - kh_pi
     - 24,681
     - 3,457
     - 0
     - 3,353.1
     - 43.0
     - digest ``cb1520afbbb0``, unit of a stitched run, 279 s
   * - kh_pm
     - 686
     - 114
     - 0
     - 94.9
     - 871.2
     - digest ``cb1520afbbb0``, unit of a stitched run, 67 s
   * - glue
     - 4,373
     - 765
     - 0
     - 607.2
     - not timed alone
     - digest ``cb1520afbbb0``, the top level of a stitched run, mapped by
       ``syn/glue.tcl``

The times are those of synthesis. Every failing end here is a path from a
port to a port, which the stitched run times between flops instead:
``pm_ctl_i`` to ``busy_o`` in kh_media, ``clr_i`` to ``sqhd_qid_o`` in
kh_cpl, and ``clr_i`` to ``rel_wr_ready_o`` and ``rel_rd_ready_o`` in
kh_ptrwalk, port to port through one inverter. The worst path of kh_buf is
``clr_i`` to a ready of the back-end slave, and every path meets the clock.
The worst path of kh_cmdctx is ``pm_ctl_i`` to ``busy_o``. The macros of
kh_cmdctx are 15 ``fakeregfile_32x46``, 4 ``fakeram7_256x34`` and 2
``fakeram7_64x256``, and those of kh_ptrwalk six ``fakeregfile_32x46`` and
four ``fakeregfile_128x64``.

kh_buf, kh_cmdctx, kh_dmard, kh_ptrwalk and kh_media are above the 30,000
cells that the flow places and routes in about an hour, and none of them is
split into submodules for layout. kh_regs at the layout size keeps every
register-file copy in flops (5 x 16 each), because the copies have only 5
entries there. Of the units in this table,
kh_cpl, kh_dmawr and kh_pi have not changed since, kh_regs and kh_irq have
changed once each (commits d34f02d and 80c071f), and the others more.

At the full size:

.. list-table::
   :header-rows: 1
   :widths: 12 9 8 8 16 10 37

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (um2), macros in ( )
     - WNS (ps)
     - RTL and notes
   * - kh_regs
     - 34,003
     - 4,356
     - 110
     - not recorded
     - -11.9
     - commit 3f3e834; 110 ``fakeregfile_32x46``; flop to flop 396.1 ps
   * - kh_buf
     - 106,123
     - 4,666
     - not recorded
     - not recorded
     - not timed alone
     - commit f5555e8, unit of the stitched run
   * - kh_dmard
     - 70,490
     - 10,054
     - 17
     - 21,106 (12,079)
     - 47.4
     - commit cd64cab; flop to flop 681.9 ps
   * - kh_ptrwalk
     - 44,938
     - 6,246
     - 6
     - 6,479.1 (494.5)
     - -90.8
     - digest ``45a9bef73ca5`` (commit db05e22), 556 s; TNS -600.2 ps on 11
       ends; flop to flop 276.6 ps
   * - kh_cpl
     - 52,552
     - 6,307
     - 31
     - not recorded
     - 40.7
     - digest ``542eacbb05cd`` (commit c6a53ed), ABC area script; flop to
       flop 837.1 ps
   * - kh_irq
     - 56,144
     - 5,371
     - not recorded
     - 7,909.7
     - 115.1
     - digest ``95e3cc99b80e`` (commit bec56eb); flop to flop 981.8 ps
   * - kh_cmdctx
     - 131,745
     - 20,215
     - 12
     - 26,607 (9,030)
     - -262.9
     - digest ``97976d40e7a7`` (commit f5df344), ABC area script, before its
       tables moved into RAMs; 7 failing ends; flop to flop 712.5 ps
   * - kh_sqarb
     - 82,620
     - 9,493
     - 4
     - 14,169 (3,784)
     - 95.1
     - digest ``359ea4efdeff`` (a tree that matches no commit), ABC area
       script, before its tables moved into RAMs; flop to flop 1014.7 ps
   * - kh_dmawr
     - 36,216
     - 4,273
     - 0
     - 4,302 (0)
     - 1.4
     - digest ``359ea4efdeff``, ABC area script
   * - kh_pi
     - 28,656
     - 3,455
     - 0
     - 3,735 (0)
     - 22.1
     - digest ``359ea4efdeff``, ABC area script
   * - kh_pm
     - 647
     - 109
     - 0
     - 89 (0)
     - 812.1
     - digest ``359ea4efdeff``; flop to flop 1489.4 ps

kh_media has never finished a run alone at the full size. kh_buf has not
changed since its run, and kh_regs, kh_dmard, kh_ptrwalk, kh_cpl, kh_irq and
kh_cmdctx have. The two failing ends of kh_regs are ``clr_i`` to the wake pulses ``sq_db_o`` and
``cq_db_o``, through the BAR0 engine and the enabled-bit select of the
doorbell's queue, and its worst path between flops runs from the doorbell's
stage 1 queue to a written bit of the CQ head. The worst path of kh_dmard
runs from ``pm_ctl_i`` to the read address of the segment file, through the
drop of a stream and the pop of its head segment, and its worst path between
flops from the tag free map through the issue of a burst to the same
address. The failing ends of kh_ptrwalk run from ``pm_ctl_i`` (the drain)
through the abort of a walker and the pop of its head entry to ``held_q``,
and from ``clr_i`` to ``rel_wr_ready_o`` and ``rel_rd_ready_o``, and its
worst path between flops is the page frame increment of a walker
(``cur_pfn_q`` to ``cur_pfn_next_q``). The worst path of kh_cpl is ``clr_i``
to ``cpl_req_ready_o``, and its worst path between flops runs from
``g4_cqid_q`` to the write address of the phase file. kh_irq was timed by
``syn/synth_report.tcl`` with the constraint file before the reference pin
was added, which changes no delay before clock tree synthesis, and its worst
path is ``msix_func_mask_i`` to ``msix_valid_o``. The worst path of kh_cmdctx
is ``clr_i`` to ``sqe_ready_o``.

Cells of kh_buf by module
~~~~~~~~~~~~~~~~~~~~~~~~~

The table below comes from a hierarchical Yosys run of kh_buf at the layout
size on digest ``dc5fe8243868`` (``syn/hier_stat.tcl`` with
``KH_DEFINES="-D KH_SMALL_BUILD"``, generic cells before mapping, summed per
submodule by ``syn/hier_stat.py``), so its totals differ from those of
``make synth``. The write data of each write port and the return queue of
each read port sit in ``kh_rf_1r1w`` register files of 32 words of 256 and
272 bits (six ``fakeregfile_32x46`` each, 24 in all). The queue of each port
keeps only its slot, beat and flags in flops, and a return queue keeps a
2-entry output FIFO.

==================  ==============  ==========================================
Submodule           Cells / flops   What it holds
==================  ==============  ==========================================
kh_buf_xbar         16,081 / 1,909  request queues, bank arbitration, bank
                                    stage, return path
kh_buf_regs         2,681 / 470     firmware window, 256-bit staging
                                    register, four 32-bit counters
kh_buf_alloc        2,173 / 443     slot states and free map, class counts,
                                    execute stage, owner table (flops at
                                    16 slots)
kh_buf_rport        1,093 / 415     chunk reads, header and end FIFOs
kh_buf_axi          1,103 / 197     back-end AW, AR and B FIFOs, burst state
kh_buf_wport        578 / 245       chunk state, end and fill FIFOs
chunk read skid     425 / 277       two chunk read requests
kh_buf              144 / 44        slot operations of kh_media, events
total               24,278 / 4,000
==================  ==============  ==========================================

Of the crossbar's 16,081 cells, the two return queues take 2,456 (1,130
flops, almost all in their output FIFOs), the four request queues 1,140 and
its own logic 12,185, nearly all of it the 256-bit selects. The return
queue is 32 places deep, the smallest macro.

kh_buf stays above about 30,000 cells at the layout size because of its
256-bit data path, which register files cannot take: the 2-to-1 write data
select in front of each of the 9 RAMs and the 9-to-1 return select of each
of the two read ports (about 2,300 multiplexers and 8,700 AND and OR terms
by count, most of the 12,185 generic cells of the crossbar's own logic), the
2-entry output FIFOs of the return queues and the 256-bit staging register
of the firmware window. kh_buf has changed since this run.

Cells of kh_cmdctx by module
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table below comes from a hierarchical Yosys run of kh_cmdctx at the
layout size (``syn/hier_stat.tcl``: ``read_slang --keep-hierarchy``,
``synth`` with the hierarchy kept, then ``stat``, summed per submodule by
``syn/hier_stat.py``, with ``KH_DEFINES="-D KH_SMALL_BUILD"`` for the layout
size). At the layout size it ran on the RTL of commit 21f8133, with the Read
walk order queue and the counted fence. Cells are Yosys generic gates and
flops, so they are fewer than the ASAP7 cell counts of ``make synth`` but
show where the logic is. Flops are flop bits, including RAM contents that
the wrappers keep in flops. Each module's figure includes its own
submodules (queues, RAM wrappers, arbiters).

The same run at the full size was last made on the RTL of commit 555d54b,
with the tag state register file but before the Read walk order queue, and
its column is given beside the layout size. Each cell gives generic cells
and flops.

=========================  ===============  ================
Module                     Layout size      Full size
                           (21f8133)        (555d54b)
=========================  ===============  ================
``kh_cmdctx`` (own logic)  1,081 / 721      1,432 / 721
``kh_cmdctx_abort``        209 / 41         209 / 41
``kh_cmdctx_cid``          13,071 / 1,418   13,136 / 1,418
``kh_cmdctx_ctx``          13 / 2           186 / 4
``kh_cmdctx_entry``        3,579 / 1,836    4,719 / 1,840
``kh_cmdctx_fw``           16,554 / 5,562   18,392 / 5,982
``kh_cmdctx_mjob``         2,801 / 476      12,181 / 589
``kh_cmdctx_retire``       4,815 / 1,202    33,281 / 4,050
``kh_cmdctx_tags``         1,319 / 169      23,572 / 3,054
walk job output queue      830 / 540        830 / 540
walk job merge arbiter     8 / 2            not a module
total                      44,280 / 11,969  107,946 / 18,241
=========================  ===============  ================

The CID table and the firmware window are 67% of the unit at the layout
size, and hold two tables that are read and written at one or two entries
per cycle but stay in flops:

* ``kh_cmdctx_cid``: the valid bits of 256 sets of four ways (1,024 flops)
  and the set decode for lookup, insert and free. They stay in flops because
  the clear must empty every set in one cycle. A register file would need a
  sweep or an epoch per entry.
* ``kh_cmdctx_fw``: the admin entry store of 8 x 512 bits is exactly 4,096
  bits, so ``kh_sram_sp`` keeps it in flops. A 64 x 64 register file would
  need the entry written in 8 steps and the transfer fields read in 3.

The target of about 30,000 cells at the layout size is therefore missed, and
the move of the CID valid bits and of the admin entry store into RAMs was
not made. Other per-tag tables that stay in flops, and why:

* ``kh_cmdctx_tags``: the free vectors and the pending and batch vectors of
  the fence free any number of tags in one cycle. The cancelled-Write mark
  (504 bits) is written at one retire and read at one tag return per cycle
  and qualifies for a register file, but the return would then be decided a
  cycle later. It was left in flops.
* ``kh_cmdctx_retire``: the in-flight, cancel, Read ready, Write ready and
  the two queued vectors (see doc/units/kh_cmdctx.rst for the reason of each).
* ``kh_cmdctx_mjob``: the head of each order queue reads ``cancel_i`` of its
  tag, a 512-way select per queue.

kh_cmdctx has changed since this run.

Cells of kh_cpl by submodule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table below splits ``kh_cpl`` by instance. It comes from a hierarchical
Yosys run of ``kh_cpl`` alone (``read_slang -DSYNTHESIS --keep-hierarchy``,
generic ``synth`` and ``stat``, with ``-DKH_SMALL_BUILD`` for the layout
size), not from ``make synth``, on the RTL of commit c6a53ed. kh_cpl has
changed since in a few lines, for the pointer file reads of kh_regs. The cells are Yosys generic gates, which ``make synth`` maps to
about 1.2 to 1.4 ASAP7 cells each. A RAM wrapper mapped to macros counts as
a few cells. The layout size has 5 CQs, 32 tags, 16 burst entries and merges
of 8.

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
     - staging and link by tag, and list head, list tail and phase by CQ
       (flops at the layout size, where they have 5 entries)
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
     - 4,133
     - 866
     - 4,352
     - 858
     - burst table with the AWID order kept by each of the 16 burst
       entries, walk, returns (the entry file ``u_entry_rf``, tags and SQ ids
       of the burst entries, is one macro at both sizes)
   * - ``u_post.u_w_fifo``
     - 5,469
     - 2,084
     - 5,624
     - 2,084
     - W beats, 8 x 259, with two strobe bits a beat
   * - ``u_post.u_desc_fifo``
     - 2,259
     - 852
     - 2,262
     - 820
     - granted bursts waiting for the walk, 8 deep
   * - ``u_post.u_aw_fifo``
     - 723
     - 393
     - 724
     - 393
     - AW requests, 4 deep
   * - ``u_post`` return and event FIFOs
     - 264
     - 135
     - 264
     - 135
     - tag and SQ returns and interrupt events
   * - whole unit
     - 41,848
     - 7,107
     - 17,740
     - 5,669
     -

The reserved tail of each CQ is held in the pointer file of kh_regs, not in
kh_cpl. ``resv_tail_q``, ``staged_tag_q`` and ``staged_sq_q`` of
``kh_cpl.sv`` are simulation twins of the formal proof and are not
synthesized. At the layout size ``make synth`` places four macros: the
staging table (two 32 x 46 tiles), the link table (one) and the burst
entries (one 128 x 64).

The pending counts of 129 CQs remain in flops with an adder each, which is
most of what is left of ``kh_cpl`` itself at full size. The request vector
needs every count to be nonzero, and the window reads the count of any CQ in
the cycle of its access, so a move into a register file needs a nonzero
vector in flops, two copies of the counts and a window that answers a cycle
later.

Cells of kh_dmard by block
~~~~~~~~~~~~~~~~~~~~~~~~~~

kh_dmard keeps its per-burst state, its segment queues and its chunk header
queues in register files (``kh_rf_1r1w``), and only the tag free map, one
done flag per tag and the first two bursts of each context in flops (see
doc/units/kh_dmard.rst). Its macros are the four reorder banks
(``fakeram7_256x256``, and ``fakeram7_64x256`` at the layout size), and
``fakeregfile_32x46`` tiles for the segment file (4) and the header file (3).
At full size 6 more tiles hold the beat-count, stream and link files of the
64 tags. At the layout size these three have 8 entries and are flops.

The breakdown below comes from a hierarchical Yosys run of ``kh_dmard``
(``read_slang -DSYNTHESIS --keep-hierarchy`` of the unit's files and the
macro stubs, ``synth -top kh_dmard``, then ``stat``) in both sizes, on the
RTL of commit cd64cab. The cells are Yosys generic gates, not ASAP7 cells,
and the flops are single-bit flops, kh_fifo storage included. A
register-file macro counts as one cell.

.. list-table::
   :header-rows: 1
   :widths: 18 42 20 20

   * - Block
     - What it holds
     - Full size
     - Layout size
   * - intake and drain (``kh_dmard``)
     - 8 stream contexts, walker binding, drain scheduler, events, header
       counts; at full size mostly the 512-way selects of ``cancel_i`` by the
       tag of each context
     - 13,177 cells, 326 flops
     - 3,069 cells, 326 flops
   * - segment queues
     - 8 queues of 8 segments of 79 bits in one register file (64 x 79),
       with a head register per context
     - 2,043 cells, 725 flops, 4 macros
     - 2,034 cells, 725 flops, 4 macros
   * - header queues
     - 8 queues of 4 chunk headers of 137 bits in one register file
       (32 x 137)
     - 3 macros
     - 3 macros
   * - ``kh_dmard_issue``
     - burst cutting for 8 contexts, AR queue, tag free map, burst lists,
       the link file and the first two bursts of each context
     - 7,340 cells, 1,044 flops, 2 macros
     - 6,561 cells, 1,109 flops
   * - ``kh_dmard_reorder``
     - the intake stage, beat-count and stream files, done queue and done
       flags, and the four banks
     - 2,708 cells, 569 flops, 8 macros
     - 2,039 cells, 485 flops, 4 macros
   * - bank write queues
     - four ``kh_fifo`` of 4 x 264 bits
     - 7,612 cells, 4,260 flops
     - 7,544 cells, 4,212 flops
   * - ``kh_dmard_align``
     - realigner stages, data and residue registers, 256-bit rotator
     - 4,045 cells, 558 flops
     - 4,045 cells, 558 flops
   * - output queue
     - ``kh_fifo`` of 8 x 270 bits
     - 5,666 cells, 2,164 flops
     - 5,666 cells, 2,164 flops
   * - intake skid
     - two ``seg_i`` entries
     - 704 cells, 463 flops
     - 704 cells, 463 flops
   * - total
     -
     - 43,298 cells, 10,109 flops, 17 macros
     - 31,665 cells, 10,042 flops, 11 macros

What remains at the layout size is mostly queues of 256-bit beats (the four
bank write queues and the output queue, 6,376 flops), which have 8 entries or
fewer and so stay in flops, and the burst cutting of ``kh_dmard_issue``,
which computes the next burst of all 8 contexts in every cycle. Bringing the
unit under 30,000 cells at the layout size needs those two changed, which
has not been done. kh_dmard has changed since this run.

Cells of kh_ptrwalk by module
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The list entries wait as raw R beats in one register file
(``kh_ptrwalk_rows``, 32 rows of 256 bits, six ``fakeregfile_32x46``
macros) and reach each walker through a head queue of 2 entries. The chunk
gate keeps the entry queues of 64 places per walker in one register file
(``kh_ptrwalk_queue``, four ``fakeregfile_128x64``), reads SGL descriptors
ahead at the gate and keeps the byte count in list order. No other table of
the unit has more than 16 entries (the row records and the group records are
per walker and read in every cycle), so nothing else is in a RAM wrapper.

The table below comes from the hierarchical run of ``syn/hier_stat.tcl``
with ``-D KH_SMALL_BUILD`` on digest ``0251c825eb95`` (commit b07b0e5), whose
cells are Yosys generic gates. Each cell gives generic cells and flops.

=====================================  ===============  =====================================
Module (layout size, generic)          Cells / flops    What it holds
=====================================  ===============  =====================================
``kh_ptrwalk`` (own logic)             3,775 / 873      the R input register, the segment
                                                        output registers and the bind, event
                                                        and AR stages
``kh_ptrwalk_rows``                    2,222 / 124      the arrival decode of the R beat, the
                                                        read arbiter and the two read stages
``kh_ptrwalk_queue``                   709 / 84         the entry queues of the chunk gate
``kh_ptrwalk_walker`` (4, own)         17,675 / 2,832   the job, the chunk header, the
                                                        segment register, the current entry
                                                        and the segment, chunk and byte
                                                        counters
``kh_ptrwalk_list`` (4, with its PRP   13,236 / 1,164   the fetch pointer, two group records,
lanes)                                                  the row records, the read pointer,
                                                        the two byte counts of a group that
                                                        returns first, the cut of a group at
                                                        the places left and the row check at
                                                        issue
``kh_fifo`` (4 head, 4 ready)          1,912 / 1,168    two list entries of 107 bits per
                                                        head queue, and two ready chunks from
                                                        kh_media per walker
round-robin arbiters                   155 / 20
the whole unit                         39,684 / 6,265
=====================================  ===============  =====================================

The four walkers' own logic, about 17,500 generic cells, is the largest
part: the job (268 bits), the chunk header, the current entry and the
segment, chunk and byte counters, all read in every cycle. Each of these
tables has 4 entries, one per walker, so the storage rule keeps them in
flops. The unit is still about 14,000 cells above the 30,000 of one layout
(``make synth``, see "Units alone with the 40% budget"). The worst path
between flops of that run runs from the R input register through the
arrival decode and the byte count in list order to ``held_q``.

The same hierarchical run at the full size was last made on digest
``45a9bef73ca5`` (commit db05e22), before the chunk gate. It gave 40,108
generic cells and 6,611 flops for the whole unit: 3,760 / 872 in its own
logic, 2,141 / 120 in ``kh_ptrwalk_rows``, 2,497 to 2,501 / 310 in each list
unit, 5,347 to 5,489 / 796 to 797 in each walker and 347 / 218 in each head
queue. Only the width of ``cancel_i`` (512 or 32 tags) differs between the
two sizes. kh_ptrwalk has changed since both runs.

Reset bypass check
~~~~~~~~~~~~~~~~~~

``make synth SYNTH_TOPS=kh_rst_sync NUM_CORES=1`` passes on commit f9fea7a,
whose ``kh_rst_sync`` is the current one, with 7 cells and 2 flops, and its
summary reads ``reset bypass OR2x2_ASAP7_75t_R u_bypass_or of flop
sync_q[1]$_DFF_PN0_ and AND2x2_ASAP7_75t_R u_bypass_and of rst_ni and
test_en_i``. The same command fails on two copies of the tree with
deliberate faults in ``kh_rst_sync``:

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
The stitched ``make synth`` at the full size also passes it (see "Whole design at the full size").

Layouts
~~~~~~~

These layouts with the split port budgets of "Constraints" were run one at
a time with ``make pnr PNR_TOP=<unit> KH_BUILD=<build> NUM_CORES=3``, on the
commits of the table. Neither the SDC nor the RTL of kh_irq and kh_regs
changed between commit 2fbc940 and commit 0c39eba. Every run passes every
check of ``syn/pnr.sh``: every net routed, no router DRC violation, no
negative slack at either corner, and a minimum and a maximum delay on every
signal port (the ports column).

========  =======  =======  ======  ======  ==========  =====  =============  ============  =============  ============  =====  ========
Unit      Build    Commit   Cells   Macros  Core (um2)  Util.  Setup WC (ps)  Hold WC (ps)  Setup BC (ps)  Hold BC (ps)  Ports  Time (s)
========  =======  =======  ======  ======  ==========  =====  =============  ============  =============  ============  =====  ========
kh_irq    small    2fbc940  9,693   0       3,190.4     42.6%  130.3          38.9          283.6          17.1          403    1,260
kh_regs   small    2fbc940  19,490  0       5,776.7     43.2%  103.9          33.9          269.7          19.0          1,510  2,003
kh_pm     default  0c39eba  1,022   0       229.4       49.1%  106.3          41.2          277.7          18.5          146    146
kh_pi     small    0c39eba  26,436  0       13,379.1    26.3%  91.4           37.8          269.2          13.3          1,104  2,655
kh_cpl    small    0c39eba  27,223  4       10,224.2    42.4%  40.7           44.3          415.8          16.7          870    2,250
kh_dmawr  small    0c39eba  29,902  0       9,104.6     41.9%  29.5           44.9          291.7          18.5          1,117  2,182
kh_sqarb  small    aaf9feb  36,162  1       15,566.8    42.5%  118.9          65.1          457.1          12.3          1,836  3,338
========  =======  =======  ======  ======  ==========  =====  =============  ============  =============  ============  =====  ========

kh_pi is placed at a lower utilization than the others (``CORE_UTILIZATION``
25 and ``PLACE_DENSITY`` 0.45 in ``syn/config.mk``), because its 256-bit
data paths had not finished detailed routing after 1 h 48 min at 40% and
0.55.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Unit
     - Worst setup path at WC
     - Worst hold path at BC
   * - kh_irq
     - ``msix_func_mask_i`` to ``msix_valid_o``, both ports of the block at
       40%
     - not recorded
   * - kh_regs
     - ``msix_rsp_i`` to the doorbell wake ``sq_db_o``
     - ``cq_tail_wr_i`` to a flop
   * - kh_pm
     - state flops to ``pm_ctl_o``, which has 20% of the period
     - ``rb_req_i`` to the prescaler
   * - kh_pi
     - ``wr_beat_valid_i`` to ``wr_beat_ready_o``
     - removal of ``rst_ni`` at the flops of the read direction
   * - kh_cpl
     - ``axi_wr_rsp_i`` to the interrupt queue of ``u_post``
     - ``cq_room_i`` to the request flops of the CQ arbiter
   * - kh_dmawr
     - ``axi_wr_rsp_i`` to the counts of the write-response tracker
     - ``beat_i`` to the hold register of the realigner
   * - kh_sqarb
     - ``fetch_en_i`` to the outstanding counts
     - the fetch data register into the fetch buffer RAM

kh_sqarb repairs hold to 40 ps before routing, where the others aim at 20 ps
(``syn/config.mk``). Its first run with 20 ps on commit 3e7a8e5 routed with
no DRC violation and 114.3 ps of setup slack at WC, but the routed wires left
-1.8 ps of hold slack at BC on the same flops into the fetch buffer RAM.
kh_buf, kh_cmdctx, kh_dmard,
kh_media and kh_ptrwalk are above the 30,000 cells of one layout and have no
layout. The whole design has no layout at either size.

Gate-level runs
~~~~~~~~~~~~~~~

``make gates GATES_CHECKS=reset`` passes on the stitched netlist of the full
size from the run on commit aaf9feb (RTL digest ``e0da47f524ab``, 661,501
standard cells) under "Whole design at the full size". The simulation ran in
101 s. After 8 cycles from unknown values 22 control outputs and every bit of
``pm_clk_en_o`` were unknown, every control output was known after 16 cycles
in reset and in every cycle up to the 2,000th after it, and at most 1,030 of
the 1,088 payload bits stayed unknown. The top-level test has not run on
this netlist.

The runs below are on the layout size of older RTL.

Both checks were run on the stitched netlist of the layout size from the run
on commit 5692e07 (RTL digest ``ab8c0c5fab25``) under "Whole design at the
layout size": the glue and the twelve unit netlists, 393,501 standard cells
and 81 RAM macros. The commands were ``make gates KH_BUILD=small
BUILD_DIR=build/small GATES_CHECKS=reset`` and, at the same time, the same
with ``GATES_CHECKS=test KH_BUILD_JOBS=5 GATES_MIN_MEMORY=4`` (run twice),
on 8 cores shared with other builds and a layout run. Every run was watched
by a memory guard outside the script that stops a run when the machine's
available memory falls under 4 GB.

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

The only netlist on which ``io_basic`` has run is the stitched netlist of
the layout size on digest ``cb1520afbbb0`` (commit 7c9cf47, 416,790
standard cells and 52 RAM macros). That RTL predates a fix in
kh_cmdctx_retire that the reset check needs, so the run is only a trial of
the build. The conversion was started by the test check of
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

The reset check was shown to fail on an unknown control output on a copy of
the stitched netlist of the layout size on digest ``1c4f37a34221`` (commit
625da96), with one deliberate fault: the flop of ``fw_quiesce_q`` in kh_pm
with its reset pin tied high. That flop keeps its value until firmware
writes it, so ``pm_quiesce_ack_o`` stayed unknown in every cycle after
reset, the check failed, and ``make gates`` exited with an error.

Not run
~~~~~~~

* The lean build has never been synthesized.
* The whole design was last synthesized at the layout size on commit
  5692e07, before the unit changes of commit aaf9feb.
* The top-level test of ``make gates`` has not run to the end under the
  script on any netlist. The reset check has run at the full size on commit
  aaf9feb only, and neither check has run on the lean build.
* kh_pm, kh_irq, kh_regs, kh_pi, kh_cpl, kh_dmawr and kh_sqarb are the only
  units laid out under the split budgets (see "Layouts").
* ``make pnr PNR_FROM_SYNTH=1`` has not been run to the end.
