Building and checking
=====================

The design is checked by a handful of make targets that call Verilator,
slang and Yosys. Verilator 5.052, slang and Yosys with its ``read_slang``
frontend must be on your ``PATH``. The scripts also need make, a C++
compiler, Perl and Python 3 with its standard library only. If ``ccache`` is
installed, the test runner uses it for the Verilator builds.

Targets
-------

=================  ==========================================================
Target             What it does
=================  ==========================================================
``make lint``      Verilator ``--lint-only -Wall`` and slang on
                   ``rtl/kh_nvme.f`` with top ``kh_nvme``, in both builds
``make test``      builds and runs every test in ``dv/tests.txt``
``make regress``   builds and runs the further seeds of the random
                   top-level tests in ``dv/regress.txt`` (not in CI)
``make coverage``  merges the line, branch and cover-point coverage of the
                   test suite and checks it per unit in both builds
``make elab``      reads the whole design into Yosys in both builds and
                   looks for latches, loops, undriven and multiply driven nets
``make mutants``   runs the planted faults of the enabled units
``make model``     runs the Murphi models (not part of CI)
``make formal``    runs the SymbiYosys proofs and the mutant equivalence
                   checks (see ``doc/formal.rst``)
``make synth``     synthesizes and times the design for ASAP7 with the
                   OpenROAD flow (see ``doc/synthesis.rst``)
``make pnr``       places and routes one top (see ``doc/synthesis.rst``)
``make gates``     runs the synthesized netlist from unknown state through
                   reset in Icarus, and one top-level test on it in
                   Verilator (needs Icarus and the flow's PDK, see
                   ``doc/synthesis.rst``)
=================  ==========================================================

``make lint KH_BUILD=small`` lints the layout size of ``make pnr`` instead of
the full size, in both builds.

Every target writes below ``BUILD_DIR``, which is ``build`` unless you set it,
so you can keep your own folder (``make test BUILD_DIR=build/mine``). A
target that cannot run its check fails: a missing file, a missing tool, a
report line that cannot be found or a time-out is never a pass.

CI runs ``.ci/run``, which installs the Debian packages it needs, checks that
Verilator, ``verilator_coverage``, slang and Yosys are present, and then runs
the six targets with an empty home folder. ``make test``, ``make coverage``
and ``make mutants`` run in that order, because coverage reads the runs of
the tests and the mutant baseline runs some tests again in the same build
folder. ``make lint``, ``make elab`` and ``make formal`` need nothing from the
others, so they start at the same time as ``make test``, in the background at
``nice`` 10, and take the cores that the tests leave idle. Each of them writes
its log to ``build/ci/TARGET.log``, which CI prints once the others are done.
Every target runs in full even when another fails, CI prints the result and
time of each at the end, and it fails if any of them failed. CI sets
``KH_TEST_JOBS`` to the number of cores (``nproc``), ``KH_BUILD_JOBS`` to half
of them (at least 2) and ``CCACHE_DIR`` to ``build/ccache``, so every build of
the run shares one compiler cache.

Time in CI
----------

CI aims at half an hour for the whole of ``.ci/run`` on an 8-core machine.
Most of the time goes to ``make test``: 44 distinct Verilator builds and 314
runs, of which 219 are top-level tests on three builds of ``kh_nvme`` (the
default and lean builds, and the layout size). The default and lean builds
of ``kh_nvme`` each write about 70 MB of C++ (38 MB of evaluation code and
32 MB of start-up code), which is compiled in as many groups as
``KH_BUILD_JOBS``, so they are the longest builds and every top-level test
waits for one of them. The coverage counters are the only other cost that
every test pays. ``make test`` builds line coverage (which gives the line and
branch points) and the user points, which are exactly what ``make coverage``
reads, so no kind can be left out. The following keep the total down:

* ``make test`` and ``make coverage`` share one coverage build per test
  configuration and one run of the table, and every top-level test of one
  build shares its Verilator build;
* the runner starts the largest builds first, so the default and lean builds
  of ``kh_nvme`` compile side by side, runs a test as soon as its build is
  done, and starts the longest tests first by their time in the last run;
* every build of a CI run shares one ``ccache`` folder, so that compiles
  that do not depend on the build folder, such as the Verilator runtime, come
  from the cache after the first build;
* ``make lint``, ``make elab`` and ``make formal`` run in the background of
  ``make test``;
* the baseline of ``make mutants`` runs all its tests in one call of the
  runner, in the build folder of ``make test``, so it reuses those builds.

The last 8-core run of ``.ci/run`` was made on a clean clone of commit 245012c, on a machine with 24 GiB of memory
(``KH_TEST_JOBS=8``, ``KH_BUILD_JOBS=4``), with nothing else running. Every target passed, in 1,821 s in all, inside
the half hour that CI aims at.

=================  ===========  =============================================
Target             Time         Note
=================  ===========  =============================================
``make lint``      361 s        in the background
``make test``      1,526 s      318 tests, 316 passed and 2 listed failures
``make coverage``  10 s         reused the runs of ``make test``
``make elab``      394 s        in the background
``make formal``    387 s        in the background
``make mutants``   281 s        30 rows, 29 killed and 1 waived
whole run          1,821 s      including the package install
=================  ===========  =============================================

In that run the two top-level builds took 366 s and 538 s, against 192 s and 276 s in the earlier run of commit
1b5d055 on an 8-core machine of the same size, and every long test took 1.3 to 1.9 times as long as it did there,
which points to a slower machine rather than more work. The tests took 7,783 s of run time, against 5,629 s
there.

The last run pinned to two cores with ``taskset -c 0,1`` (so ``nproc`` gave 2, ``KH_TEST_JOBS=2`` and
``KH_BUILD_JOBS=2``) was made on a clean clone of commit 07d38a6, which has the RTL and tests of this release,
while the other six cores ran ``make regress`` for its first 8 minutes and were idle after that. Every target
passed, and the whole run took 4,517 s (75 minutes), inside the 100 minutes that a 2-core machine allows.

=================  ===========  =============================================
Target             Time         Note
=================  ===========  =============================================
``make lint``      301 s        in the background
``make test``      3,888 s      318 tests, 316 passed and 2 listed failures
``make coverage``  9 s          reused the runs of ``make test``
``make elab``      304 s        in the background
``make formal``    280 s        in the background
``make mutants``   617 s        30 rows, 29 killed and 1 waived
whole run          4,517 s      including the package install
=================  ===========  =============================================

In that run the tests took 5,463 s of run time and the two top-level builds 398 s each. The four longest tests,
``top_prp_list_error`` and ``top_random_prp`` in both builds, took 165 s to 198 s each. A clean clone has no times of
earlier runs, so the runner starts its tests in the order of their time-outs. The random top-level tests run at about
6,000 cycles per CPU second with coverage at ``-O1``. ``-O2`` and a run without coverage have not been measured.

The two builds
--------------

Two configurations ship: the default build and the lean build, in which
protection information and SGL are left out. The lean build is selected by
the macro ``KH_LEAN_BUILD``, which makes ``kh_pkg::KhCfg`` the lean
configuration. ``make lint`` and ``make elab`` always cover both builds. A
test names the builds it runs in.

Lint
----

``rtl/lint/lint.sh`` runs four passes: Verilator and slang, each in the
default and the lean build. Verilator fails on any warning of ``-Wall``, and
slang runs with ``-Wextra -Werror``. Waivers are kept in two files, each with
its reason on the line above it:

============================  ===============================================
File                          Waivers
============================  ===============================================
``rtl/lint/verilator.vlt``    ``UNUSEDPARAM`` in ``kh_pkg.sv`` (constants
                              that one unit or build leaves unused),
                              ``SYNCASYNCNET`` on ``rst_ni`` (named in
                              ``disable iff``, which Verilator counts as a
                              synchronous use) and ``PINCONNECTEMPTY`` (an
                              output left open on purpose, as in
                              ``.count_o()``)
``rtl/lint/slang.f``          ``-Wno-useless-cast`` (width casts written for
                              every parameter value) and
                              ``-Wno-case-redundant-default`` (the default
                              arm of a ``unique case`` gives safe values)
============================  ===============================================

To lint one unit on its own, give its folder under ``rtl/``::

    make lint-unit UNIT=buf
    make lint-unit UNIT=cmdctx TOP=kh_cmdctx_ctx

The unit is read with the package and ``rtl/common/kh_common.f``, and the top
is ``kh_<unit>`` unless you set ``TOP``.

Elaboration
-----------

``syn/elab.tcl`` reads the design with ``read_slang`` and ``-DSYNTHESIS``,
together with the blackboxes in ``syn/asap7_stubs.sv`` for the ASAP7 RAM
macros and clock-gate cell. It runs ``hierarchy``, ``proc`` and ``flatten``,
writes the netlist as JSON, and runs ``scc`` and ``check -assert``.
``syn/elab_check.py`` then judges the Yosys log and the netlist. It fails on:

* a latch anywhere but in ``kh_clk_gate``;
* a combinational loop, found by ``scc`` or by ``check``;
* a net without a driver, which ``read_slang`` ties to ``x``;
* a bit with more than one driver;
* a missing report line of ``scc`` or ``check``, or a Yosys error.

Note that an incomplete assignment in ``always_comb`` does not show up as a
latch after ``read_slang``, but as a loop, so it is still caught. To check
one unit, run ``make elab-unit UNIT=buf`` (``TOP`` works as for lint). The
log and netlist are kept in ``BUILD_DIR/elab``.

Tests
-----

``dv/run_tests.py`` builds and runs the tests listed in ``dv/tests.txt``. A
build is shared by every test with the same sources and options. Builds and
tests run in parallel, four at a time unless you set ``KH_TEST_JOBS``, and
each Verilator build uses two jobs unless you set ``KH_BUILD_JOBS``. The
largest builds start first, and a test whose build is done goes ahead of a
build that has not started, the longest tests first, so that a long top-level
test does not start last. A test's length is its time in the last run that
timed it, which the runner keeps in ``BUILD_DIR/tests/times.json`` (apart for
runs with and without coverage), or its time-out when it has none, as in a
clean clone.

The C++ that Verilator writes is compiled at ``-O1`` for the code that runs
every cycle (``OPT_FAST``), which also covers the C++ harness, and for the
Verilator runtime (``OPT_GLOBAL``). The code that runs once at start-up
(``OPT_SLOW``) stays at ``-O0``, because it is close to half of the
top-level source. Never add ``-march=native``.

``make test`` passes ``--coverage`` to the runner, which builds every test with
``--coverage-line --coverage-user`` and has each run write its coverage file
next to its log. The coverage counters do not change what a test does, so its
checks judge it exactly as before, and ``make coverage`` then needs no build
or run of its own. The counters make the runs slower (the top-level tests
took about 1.5 times as long in the runs measured for this page), which
matters only against a test's wall-clock time-out. Without ``--coverage`` the runner builds without the
counters, as ``make mutants`` does. You can name tests or
patterns, either on the command line or through ``TESTS``::

    make test TESTS='common_*'
    python3 dv/run_tests.py --build lean 'buf_*'

Each test prints a progress line when it ends. The last line reads exactly
``N passed, N failed``, and the line before it gives the count of known
issues. The target fails if any test fails that is not a known issue.

Writing a test
~~~~~~~~~~~~~~

A SystemVerilog testbench must:

* check its results against a reference model or an independent
  computation, never against the design;
* stop with ``$fatal`` on the first mismatch;
* have a cycle watchdog that calls ``$fatal`` when the test runs too long;
* print ``TEST PASSED`` on a line of its own at the end, and nothing else
  that reads so.

Tests are built with ``--binary --timing --assert -Wno-fatal
-x-assign unique -x-initial unique --timescale 1ns/1ps`` and run with
``+verilator+rand+reset+2 +verilator+seed+N``, so every flop without a reset
starts from a random value that the seed fixes. Random stimulus must draw on
``$urandom`` so that the seed decides it. A C++ harness must call
``Verilated::commandArgs`` so that the same options reach it.

A test that exits with a nonzero status, exits without ``TEST PASSED``, runs
past its time-out, or cannot be built counts as failed.

Registering a test
~~~~~~~~~~~~~~~~~~

Add one line to ``dv/tests.txt``. The columns are separated by spaces:

===========  ================================================================
Column       Contents
===========  ================================================================
name         letters, digits and underscores, unique in the table
kind         ``sv`` (testbench built with ``--binary``) or ``cpp`` (C++
             harness built with ``--cc --exe --build``)
builds       ``default``, ``lean`` or ``default,lean``
top          top module of the build
sources      comma-separated files, folders or ``.f`` lists, from the
             repository root
options      any number of further columns, as in the list below
===========  ================================================================

A folder stands for its ``*_pkg.sv`` files followed by its other ``.sv`` and
``.cpp`` files in name order. A ``.f`` list is read with ``-F``, so its paths
are relative to the list. The options are:

* ``+define+X``, ``+incdir+D``, ``-DX``, ``-GP=V`` and ``-ID``, which go to
  the Verilator build;
* ``build:ARG`` for any other Verilator argument, one per column;
* ``+plusarg`` and ``run:ARG``, which go to the run;
* ``timeout=S``, the wall-clock limit of the run in seconds (300 if not
  given);
* ``seed=N``, the value of ``+verilator+seed`` (1 if not given).

``{root}`` in an argument stands for the repository root, which a C++ harness
can use in ``-CFLAGS``. For example::

    buf_slots  sv  default,lean  tb_kh_buf  rtl/kh_pkg.sv,rtl/common,rtl/buf,dv/unit/buf/tb_kh_buf.sv  timeout=120

Known issues
~~~~~~~~~~~~

A test that is known to fail is listed in ``doc/known_issues.rst``, in the
simple table whose first column is the test name and whose second is the
reason. Write ``name[default]`` or ``name[lean]`` to list one build only. The
runner still builds and runs these tests, reports them as known issues and
does not fail on them. When one of them passes, the runner says so, and you
should remove its row. A name in that table that is not a registered test is
reported as a note, because the table also lists missed targets and missing
features.

Coverage
--------

``make coverage`` runs ``dv/coverage.py``. It takes the coverage file of every
run of the whole test table, merges the files of each build with
``verilator_coverage --write`` into ``BUILD_DIR/coverage/<build>/merged.dat``,
and reports lines and branches for each unit (each folder ``rtl/<unit>/``, and
``rtl/`` for the top and the package) and in total, in the default and the
lean build. The runs are those of the last ``make test`` when it ran the whole
table on the same sources, which the script checks with a hash of ``rtl/`` and
``dv/``. Otherwise it runs the whole table with ``--coverage`` first.

Verilator 5.052 gives two kinds of point with ``--coverage-line``, and the
script counts them as follows:

==========  ==================================================================
Figure      Points counted
==========  ==================================================================
lines       every point of type ``line``: the body of each ``always`` or
            ``initial`` block, each arm of an ``if`` that has an ``else``,
            and each ``case`` item, where each point covers the source lines
            of its statements
branches    every point of type ``branch``, which Verilator gives to both
            arms of an ``if`` without ``else`` (the missing ``else`` counts as
            an arm) and to both arms of a ``?:``, plus the ``line`` points
            that are arms of a decision (``if``, ``else if``, ``else`` and
            ``case`` items)
==========  ==================================================================

So a branch is one arm of an ``if``, ``case`` or ``?:``. A ``case`` without a
``default`` has no point for the value that matches no item, and a condition
made of several terms counts as one decision (expression coverage is not
measured). A point is a place in the source: every instance and every
parameter set of a module, and every test build, add to the same point, and
the point is hit when any of them hits it. Points in testbench files are not
counted.

A figure under 90% fails the target, unless ``doc/known_issues.rst`` lists it
in its Missed targets table with a row that reads, for example,
``Coverage of rtl/buf/ branches in the lean build`` (``all RTL`` names the
total). A listed miss is reported apart and does not fail. The target also
fails when a run of the table wrote no coverage file (a crash, a time-out or a
build error), when ``verilator_coverage`` fails, or on a line of the merged
file that it cannot read. A test that is listed as failing in
``doc/known_issues.rst`` and wrote no file is reported apart, with its
status, because its failure is already known. A run that failed its checks but wrote its file is
counted, with a note.

The cover points of the test plan (``doc/verification.rst``, Cover points) are
Verilator user points that the C++ harness declares on the page
``v_user/plan``. Every bin of the plan must be present in each build that it
names and hit at least once, and the harness may declare no bin that the plan
does not list. A bin that is never hit fails, unless the Missed targets table
lists it as ``Cover point reset.flr.fetch in the default build``.

Exclusions are kept in ``dv/coverage_exclusions.txt``, one a line. Each names
a line (``rtl/buf/kh_buf.sv:120``), a line range (``:120-131``) or a function
by name, which stays right when the lines around it move, followed by its
reason::

    rtl/pi/kh_pi_crc.sv:crc_matrix constant function, run only at elaboration to set the localparam Matrix

An excluded point is left out of both figures and counted in the report. An
exclusion that matches no point fails the target, so a stale line is seen when
the RTL moves. The list of points that no run hit is written to
``BUILD_DIR/coverage/<build>/missed.txt``, and the figures to
``BUILD_DIR/coverage/summary.tsv``. To see the counts line by line, run::

    verilator_coverage --annotate build/coverage/ann --annotate-min 1 build/coverage/default/merged.dat

Without ``--partial``, the script needs the runs of the whole table, and it
runs the whole table itself when the last ``make test`` did not. To look at
the coverage of a few tests instead, run them with coverage and then the
script with ``--partial``::

    make test TESTS='top_prp_list_error_lean'
    python3 dv/coverage.py --partial

It merges only the runs of the last call of the runner with ``--coverage``,
which the runner lists in ``BUILD_DIR/tests/coverage_last_runs.json``, into
``BUILD_DIR/coverage/partial/``. It prints the figures and the cover points
without judging them, because a few tests cannot meet the targets, and fails
only when a run wrote no coverage file, a file cannot be merged or read, or
the runs were made on other sources.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` holds deliberate test faults: each
row is a one-line change to a unit's RTL, the test that must catch it, and an
optional waiver. The faults are applied only to copies of ``rtl/`` in
``BUILD_DIR/mutants``, never to the design.

Rows are drawn by ``dv/mutants/draw.py`` when a unit's tests first pass::

    python3 dv/mutants/draw.py --unit buf --count 3 --test buf_slots

The script lists the candidate lines of ``rtl/<unit>/*.sv`` outside
assertions, resets, declarations and generate constructs, and splits them
into control lines (conditions in ``always`` blocks and assignments to
state, valid and ready signals) and the rest. It draws half of the rows from
each with ``shuf``, whose random source is generated from the unit name, and
picks each line's fault with ``shuf`` from the operators that fit the line:

* ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped;
* ``+ 1`` and ``- 1`` swapped;
* ``<`` to ``<=``, ``>`` to ``>=`` and ``>=`` to ``>``;
* ``1'b1`` and ``1'b0`` swapped;
* an ``if`` condition inverted;
* the second term of an ``&`` or ``|`` dropped.

The script only adds rows. A row leaves the table only if it does not build
or its line is gone.

``make mutants`` runs the rows of the units listed in
``dv/mutants/units.txt``. It first runs each named test on an unchanged copy,
which must pass. It then copies ``rtl/`` for each row, checks that the line
still holds the old text, replaces it and runs the test. The result is one of
the following:

=================  ==========================================================
Result             Meaning
=================  ==========================================================
killed             the test failed, by a check, an assertion or its watchdog
survived           the test passed
not a kill         the copy did not build, the run timed out or crashed, or
                   the old text was not found
=================  ==========================================================

A survivor or a non-kill fails the target unless its row carries a waiver
with a reason, and at most two rows may carry one. A survivor needs a new
test, or a proof that the fault does not change the design's behaviour.
While ``dv/mutants/units.txt`` lists no unit, ``make mutants`` says that no
unit is enabled yet and passes.
