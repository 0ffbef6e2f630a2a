Build and check flow
====================

Make targets
------------

``make lint``
  Verilator ``--lint-only -Wall`` and slang (all warnings as errors) on every target of
  ``lint/targets.txt`` (the shipped configurations, the test configurations of the parameter
  range, the common cells, the two-die testbench in each configuration and the mixed pair, the
  unit-test benches of the folders listed, and one configuration that slang must refuse), then
  Verible's format check on every ``.sv``, ``.svh`` and ``.v`` file under ``rtl/``, ``dv/`` and
  ``lint/``. The checks run in parallel, ``JOBS`` at a time, the two-die ones first; unit tests
  that share a build (same ``TOP``, ``FILES`` and ``VFLAGS``) share one slang check, named after
  the first of them. Details and waivers: ``lint/README.rst``.

``make test``
  Builds every test under ``dv/tests/`` with Verilator and runs the seeds of the seed tier
  ``SEEDS`` (``scripts/run_tests.py``; section "Seed tiers"): ``SEEDS=ci`` (the default, what CI
  runs) runs each test's ``CI_SEEDS``, or its first seed where it has none; ``SEEDS=all`` runs
  every seed of every test's ``SEEDS``. ``make test TESTS=fifo`` runs the tests whose folder path
  contains ``fifo``; a pattern with ``*``, ``?`` or ``[`` is a glob.
  ``scripts/run_tests.py --build-only`` builds the selected tests and runs no seed. With
  ``COVERAGE=1`` (``--coverage`` of the runner) every build is instrumented for coverage and every
  seed writes its coverage data (section "Coverage"); CI builds that way. The default
  ``COVERAGE=0`` builds without the counters, for a quicker run by hand.

``make coverage``
  Run after ``make test COVERAGE=1`` on the same ``BUILD`` with the same ``TESTS`` and ``SEEDS``:
  merges the coverage data of every seed of the tier of every test (``TESTS`` narrows the
  selection as for ``make test``) and reports line and branch
  coverage of the RTL and the covergroup bins against the targets (``scripts/coverage_report.py``,
  section "Coverage"). It builds and runs nothing.

``make elab``
  Yosys reads every design target of ``lint/targets.txt`` once with ``read_slang`` (``SYNTHESIS``
  defined), the hierarchy kept, and checks it twice, with the hierarchy kept and then flattened
  (Yosys ``flatten``), failing on a latch other than the clock gate's, a combinational loop, an
  undriven or a multiply driven net; with the hierarchy kept, every module instance is checked on
  its own, so a net that two modules drive through their ports fails, and flattened, a loop or a
  driver across module boundaries fails. ``JOBS`` Yosys runs at a time, one per target.

``make formal``
  SymbiYosys proofs of the small control blocks (``scripts/formal.py``, section "Formal proofs"):
  every task of every ``dv/formal/*.sby``, ``JOBS`` at a time, one line per proof with ``PASS``
  or ``FAIL``, its wall time and log; ``scripts/formal.py NAME`` runs the proofs whose name
  contains ``NAME``.

``make mutants``
  The planted one-line RTL faults of ``dv/mutants/mutants.tsv``, each in a copy of the tree and
  run against its test (``scripts/mutants.py``, section "Mutants"); ``scripts/mutants.py ID...``
  runs some of them; ``scripts/mutants.py --locate`` only checks that every row's anchor is
  still found in the RTL, once.

``make synth CONFIG=rfctl`` (or ``CONFIG=bbdfe``)
  Synthesis of one shipped configuration with the OpenROAD flow scripts on ASAP7 and its
  post-synthesis timing report at the slow corner for setup and the fast corner for hold
  (``syn/synth.mk``; settings, constraints and results in ``syn/README.rst``). RF-control runs
  as one flat design by default and ``SYNTH_FLOW=units`` unit by unit; Baseband-DFE runs unit
  by unit (``UNIT_JOBS`` units at a time): each unit of ``dnb_d2d_top`` and the top's own logic
  (reset synchronizers, crossing-reset gates, event merges, status and error-report assembly) is
  cut out of the elaborated configuration and synthesized and timed as its own top under
  ``syn/dnb_d2d.sdc`` in unit mode. Before the units, the budget check compares the
  unit-boundary budgets of the SDC on every net of the elaborated top and stops the run on a
  mismatch. Not part of CI.

``make pnr CONFIG=rfctl PNR_UNITS="..."``
  Layout unit by unit (``syn/pnr_units.sh``): each unit of ``PNR_UNITS`` synthesized as in the
  unit flow, then floorplan, placement, clock-tree synthesis, routing and the flow's final
  report (which extracts the parasitics), then ``syn/pnr_report.tcl`` times the routed unit with
  those parasitics under ``syn/dnb_d2d.sdc`` at both corners, and ``syn/pnr_table.sh`` prints
  the table and fails a unit with a negative setup or hold slack, a router violation or an
  unrouted net. ``make pnr-report`` makes the timing report and the table again for the units
  of ``PNR_UNITS`` that are routed in ``BUILD``, under the SDC as it is now, with no layout step.
  Not part of CI (a unit takes up to hours).

``make gates CONFIG=rfctl``
  Gate-level checks of the netlist of ``make synth`` with the same ``BUILD``
  (``scripts/gates.sh``; section "Gate-level checks"). Not part of ``make all`` or of CI.

``make all``
  ``lint test elab``. ``make clean`` removes the build folder.

``make ci``
  The CI command (``scripts/ci.sh``; section "CI"): ``make lint``, ``make test COVERAGE=1
  SEEDS=ci``, ``make elab``, ``make coverage SEEDS=ci``, ``make formal`` and ``make mutants``, in
  that order, each run even when an earlier one failed. It prints each target's verdict, wall
  and CPU time and closes with ``ci: N passed, N failed`` over the six targets; it exits 1 if any
  failed.

``make lint`` and ``make elab`` print one ``PASS`` or ``FAIL`` line per check with its log path
(failures followed by the first lines of the log) and close with ``lint: PASS (...)`` or
``lint: FAIL (N of M checks failed)`` (likewise ``elab:``, ``formal:`` and ``mutants:``); they
exit 1 on any failure.

Variables: ``BUILD`` (build folder, default ``build/`` in the repository, ignored by git) and
``JOBS`` (processes at a time of ``make lint``, ``make test``, ``make elab``, ``make formal`` and
``make mutants``; default the
number of cores this process may run on, so ``taskset -c 0,1 make ...`` runs two), ``TESTS``
and ``SEEDS``. CI runs ``.ci/run``, which installs the Debian packages it needs, checks that the
tools are on the path (``verilator_coverage`` included) and runs ``make ci``.

Tests
-----

A test is a folder ``dv/tests/<group>/<name>/`` with a file ``test.cfg`` of ``KEY=VALUE`` lines
(``#`` starts a comment line):

``TOP``
  Top module of the testbench.
``FILES``
  Space-separated ``.f`` file lists and source files, paths relative to the repository root.
``SEEDS``
  Space-separated fixed seeds; the test runs once per seed of ``make test SEEDS=all``.
``CI_SEEDS``
  Optional: the seeds, one or more of ``SEEDS``, that the CI tier runs (``make test``,
  ``SEEDS=ci``); without it the CI tier runs the first of ``SEEDS``. Section "Seed tiers".
``TIMEOUT``
  Wall-clock seconds allowed per seed.
``ARGS``
  Optional plusargs for every seed. ``{root}`` is replaced by the repository's absolute path.
``VFLAGS``
  Optional extra Verilator options for the build.

Tests with the same ``TOP``, ``FILES`` and ``VFLAGS`` share one build: the top-level tests,
which choose their test class with a ``+TEST=`` plusarg, are built once per testbench file list
(``dv/tb/tb_bbdfe.f``, ``tb_rfctl.f``, ``tb_mixed.f``), in the folder of the first of them. A
build has two steps, run from the repository root::

    verilator --cc --exe --main --timing --assert -x-assign unique -x-initial unique -Wno-fatal \
      --verilate-jobs 1 --output-split 5000 --output-split-cfuncs 5000 --output-groups 2*JOBS \
      --top-module TOP -Mdir OBJ -o sim VFLAGS FILES
    make -C OBJ -f VTOP.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 [VM_PARALLEL_BUILDS=0]

``--output-split`` and ``--output-split-cfuncs`` cut the generated C++ into files and functions of
at most 5000 statements, so that no single function is too large for the compiler;
``--output-groups`` then concatenates the files into two compile units per job (at least two), so
that the compile runs in parallel while each compiler run, which loads the model's large precompiled
header, covers many files. Measured on the RF-control two-die testbench (three jobs, a loaded
machine): 449 compile units took about 690 s of compiler CPU time, 12 groups 174 s. The C++ is
compiled with ``-O1`` for the per-cycle code, ``-O0`` for the code that runs once (construction,
initial values) and ``-O1`` for the Verilator runtime, instead of Verilator's default ``-Os``: on
the same testbench the compile took 174 s of CPU time against 227 s at ``-Os``, and two tests ran in
the same CPU time within the measurement's spread (7.6 to 10.7 s and 24.4 to 25.0 s per seed).
``OPT_FAST=-O2`` does not pay either: side by side on the RF-control build's C++ (three jobs, six
per-cycle compile units), the per-cycle units took 1.5 to 2.3 times the compiler CPU time of ``-O1``
(129.7 s in all at ``-O1``, 212.3 s at ``-O2``; the largest unit, which bounds the build's wall
time, 65.8 s and 98.2 s), while three seeds ran 7 to 11% faster with identical logs
(``err_directed_f68`` seed 1 68.1 s and 61.9 s of CPU time, ``pm_l2`` 24.2 s and 21.6 s,
``train_sb_stale_rfctl`` 15.8 s and 14.7 s): about 9% of the build's 1,170 s of simulation is about
105 s, barely more than the 83 s the compile loses, and the build on the critical path gets longer.
A verilation runs single-threaded (``--verilate-jobs 3`` saved 5% of its time). Where ``ccache`` is
installed (``.ci/run`` installs it), make runs the compiler through it (``OBJCACHE=ccache``, cache
in ``BUILD/ccache``): the Verilator runtime, the same C++ with the same flags in every build, is
then compiled once per build folder instead of once per build, which took a unit-test build from
about 12 s to 2 to 4 s of CPU time. CI starts from a fresh clone, so the cache starts empty there
whatever ``HOME`` is (the cache is in the build folder; ``ccache`` with ``HOME`` unset or pointing
nowhere compiles and caches normally), and the model's own files always miss: side by side,
``ccache`` added 0.5 s (3 to 5%) to a miss of a two-die compile unit (9.3 and 9.6 s, 21.4 and 22.0 s
of user time; its depend mode was no faster), well under what the runtime's hits save in each
further build.

A build whose generated C++ (``OBJ/VTOP*.cpp``) is under 30 MB, that is every build but the three
two-die testbench builds (50 to 111 MB; the largest unit-test build, ``phy_pair_skew``, is 24 MB),
is compiled as one unit: with ``VM_PARALLEL_BUILDS=0`` Verilator's makefile includes all generated
files in one ``VTOP__ALL.cpp``, compiled once with ``OPT_FAST`` and without precompiled headers.
Verilator does not group the files of these small models (``--output-groups`` leaves them as 8 to
119 units), and each unit paid for the two precompiled headers and its own compiler start. Measured
side by side (same moment, one job each, Verilator runtime included, no ``ccache``): the
``ltsm_timeout`` bench's C++ took 42.5 s of CPU time in 35 units and 18.5 s as one unit (45 s
instead of 75 s of wall time), ``pack_unpack_random`` 50.7 s and 24.9 s. The 30 builds of the
unit tests (``dv/tests`` without ``top``; three jobs, load about 11, fresh build folder) took
335 s of CPU time against 737 s in the full run of the previous flow (8 jobs, load about 20), and
their 92 seeds wrote the same logs as there (every line but the Verilator wall and CPU report).

Each seed runs in its own folder below the build folder with
``+verilator+rand+reset+2 +verilator+seed+SEED ARGS``, so every run starts from a random initial
state.

Scheduling: the runner holds ``JOBS`` slots (``--jobs``, default the cores the process may run on,
from its CPU affinity). Every verilation, C++ compile and simulation holds one slot; the make of a
C++ compile receives the slots as a GNU make jobserver and takes further slots for its parallel
compiles, so that no more than ``JOBS`` processes run at once. A free slot goes to the ready task
with the longest expected chain: for a seed its own expected time, for a build's verilation and
compile the build's expected time plus that of its longest seed. So the two-die builds start first,
the longest seeds start as soon as their build is done, whatever build they belong to, and the small
builds and short seeds fill the slots at the end. A task (a seed, a verilation or the compile of
another build) yields to a running compile of a build with a longer chain while that compile has at
least as many compile units waiting for a slot as there are free slots (make takes them): the large
builds are not slowed by the seeds and builds of the smaller ones, and no slot stays empty while
work waits. Expected times come from ``scripts/test_times.txt`` (the ``test_times.txt`` of a run
of the CI command, committed), overridden by the ``BUILD/test_times.txt`` of the last run in the
build folder; a test in neither is expected to take a tenth of its ``TIMEOUT`` per seed, a build
60 s. They only order
the work: a wrong figure costs time, never a result. A make killed at its time-out cannot give back
the slots its compiles held; the runner puts them back once no compile runs.

A seed passes only if the simulation exits with code 0 within ``TIMEOUT``, prints a line starting
``TEST PASSED`` and prints no line containing ``TEST FAILED``, ``%Error`` or ``%Fatal``. A time-out
is a failure, and so is a build failure, for every seed of the test. A test that cannot run
(a bad ``test.cfg``) fails. A run that finds no test fails. Each of a build's two steps may take
1,800 s of wall time (``--build-timeout`` changes it; on a heavily loaded machine a two-die compile
can take longer).

Output: a ``BUILT`` line per build with its wall time (verilation and C++), its CPU time and the
peak memory of its largest process; one line per test and seed, ``PASS``, ``FAIL`` or
``KNOWN-FAIL``, the test folder, the seed, its wall time, the reason of a failure and the log path
(``build/tests/<group>/<name>/seed<N>.log``; the build log is ``build.log`` beside it). A failure is
followed by the last lines of its log. Lines a test prints with a measured figure (starting
``THROUGHPUT`` or ``LATENCY``) are repeated under the seed's result line, so ``make test`` shows
every figure. The run closes with a line ``SIMTIME`` per build (its tests, seeds and the wall time
of its simulations summed over the seeds; ``BUILD/test_times.txt`` lists the wall time of each build
and the same sum per test, the slowest first, and ``BUILD/schedule.txt`` the start and end of every
task in seconds from the start of the run), the list of failures, a line ``test: wall ... s, cpu ...
s in N builds and ... s in simulations``, a line ``N known-fail`` and the line ``N passed, N
failed``, counting seeds. The exit code is 1 if any seed failed or no test ran.

Known failures
~~~~~~~~~~~~~~

``dv/tests/known_failing.txt`` lists tests that fail for a known reason, one a line::

    dv/tests/<group>/<name>  # reason

A listed test still runs. Its failures are reported as ``KNOWN-FAIL`` and do not fail the run; if
it passes, it is reported as ``PASS`` with a note to remove it from the list (and counts as
passed). A build error is never a known failure: when a listed test fails to verilate or to
compile (or its build times out), or its ``test.cfg`` cannot be read, or the runner could not
judge a seed, each of its seeds is reported ``FAIL`` (with the note that a build error is never a
known failure) and the run fails. An entry without a reason, or one that names no test, fails
the run. The CI tier of a listed test holds the seed that fails (``CI_SEEDS``), so that CI shows
the known failure.

Coverage
--------

Instrumentation. With ``--coverage`` the runner verilates every build with
``--coverage-line --coverage-user dv/coverage/dnb_coverage.vlt``: line and branch counters in the
RTL, the covergroups of the testbench compiled (without ``--coverage-user`` they are ignored), and
a configuration file whose ``coverage_off -file "dv/*"`` leaves the testbench, the reference
model, the agents and the bound checkers without line and branch counters (they are not measured,
and their counters would slow every seed; the rule does not touch the covergroups). Each seed runs
with ``+verilator+coverage+file+coverage.dat`` and writes ``coverage.dat`` in its own folder
(``BUILD/tests/<group>/<name>/seed<N>/``); the runner removes the file of an earlier run of the
seed before it starts, so a seed that did not finish leaves none. The pass rule of a seed is
unchanged. The suite is built and run once; ``make coverage`` only merges and reports.

What is counted. Verilator's line points are the statement blocks of the RTL, each arm of an
``if`` that has an ``else`` and each ``case`` item; its branch points are the two arms of an
``if`` without an ``else`` and of a ``?:`` operator. The report counts:

- lines: every line point;
- branches: every decision outcome, that is every branch point and every line point that is an
  arm of an ``if`` or a ``case`` item (an ``if`` with its ``else``, a ``case`` with its items and
  a ``?:`` with both its arms: nothing counted twice within one figure).

A point is identified by its file, line, column and kind, and counted as reached when any seed of
any build reached it in any instance or parameter set: both configurations, the mixed pair and
the unit benches are merged, so a branch that is constant in one configuration and taken in the
other counts as reached. Only files under ``rtl/`` are counted. The per-unit table has one row per
folder of ``rtl/`` (``common`` includes ``common/tech``).

Cover points. Every bin of every covergroup of the testbench, and every cover property of its
checkers (named by instance and label, so that both configurations merge), is read from the merged
data (``get_coverage()`` returns 0 in Verilator 5.052): the report lists per covergroup the bins
hit and fails on a bin or cover property that no seed hit and that neither the exclusions nor
the known gaps name. It also fails when a covergroup declared in a file under ``dv/`` is in no
data file (a covergroup no build compiles would otherwise go unchecked). ``cg_pm`` (PM phase
transitions of the adapter LSM, ``dnb_lsm_pm_sva``) is sampled from the checker's clocked block
at the edge after each phase change, with the phase left and the phase entered as its arguments,
both read before that edge updates the previous phase; a covergroup clocked by the same edge
read the previous phase after its update, so every transition read as a phase to itself.

Exclusions. ``dv/coverage/exclusions.txt`` holds every exclusion, one a line with its reason
after ``#``: ``line``, ``branch`` or ``point`` (both) ``rtl/FILE:LINE[-LINE]`` with an optional arm
(``if``, ``elsif``, ``else``, ``case``, ``cond_then``, ``cond_else``) and the text of the first
line in double quotes, for the points that start on those lines, and where that text is not
unique within 60 lines of ``LINE`` a context after it: ``next "TEXT"``, the text of the line
after it, or ``prev "TEXT"``, the text of the line before (as the ``context`` column of the
mutants, section "Mutants"; a line before is needed where the next lines are alike, as
``endcase`` after two ``default`` arms). The lines are taken where that text, with its context,
is now within 60 lines of ``LINE``, so an exclusion follows its code as the RTL is edited; an
exclusion whose text is not found there, or is found more than once (its nearest match may not
be the line it was written for), fails the report. ``scripts/coverage_report.py --locate``
checks only that every such exclusion is found, once, and reads no data. ``bin`` with one or
more names ``covergroup.coverpoint.bin``; ``cover`` with one or more names ``instance.label`` of
cover properties (in a name, ``*`` stands for any text). Reasons
are a constant branch of the other configuration, an elaboration-time function or check, an
assertion-only line, a default arm that no value of its selector reaches, or a bin that the
specification makes unreachable; code or a bin that no test reaches is never excluded: it gets a
test, or stands as a known gap (a bin in ``known_gaps.txt``, below; RTL lines and branches in the
README's known issues). An excluded point
counts in neither figure. An exclusion that matches nothing, or a point or bin that a seed
reached, fails the report (so an exclusion cannot outlive its reason).

Known gaps. ``dv/coverage/known_gaps.txt`` lists, in the same format (``bin`` and ``cover``
lines only), the bins and cover properties that the design can reach but no test hits yet, each
with its reason (a training outcome no test asks for, a transition to TRAINERROR no test
provokes, a burst length no test draws). An unhit bin listed there is reported under "known
gaps" with its reason and does not fail the report; it still counts among the bins, as not hit.
An entry that names no bin fails the report; an entry all of whose bins are hit is reported, to
be removed. Each gap stands in the README's known issues.

The check. ``make coverage`` fails (exit 1) when the line or the branch figure is below 90 %, when
a bin is unhit and neither excluded nor a known gap, when a seed of the tier (``SEEDS``) of a
selected test has no data file (except a seed of a test listed in
``dv/tests/known_failing.txt``: a failed seed stops before Verilator writes its data, so it is
not counted and the report names it in a ``NOTE``), when a data file
cannot be read to its last line, holds no reached RTL point (unless a ``nocode`` line of the
exclusions names the test: a test whose RTL has no procedural code, such as the clock gate built
as one ASAP7 cell) or is not in Verilator's format, when
``verilator_coverage`` is missing or fails, and when an exclusion has no reason, is not found or
found more than once, matches nothing or matches a reached point. It merges with ``verilator_coverage --write BUILD/coverage/merged.dat``
and writes ``BUILD/coverage/report.txt`` (the tables, every unreached line and branch point and
every unhit bin); it prints the tables, the first 40 unreached points of each kind, the unhit
bins, the known gaps, each error and a closing line ``coverage: PASS`` or ``coverage: FAIL`` with
both figures.
``verilator_coverage --annotate <folder> BUILD/coverage/merged.dat`` writes the sources with the
counts beside each line, for finding what a point is. The targets are the whole suite's: with
``TESTS`` the report covers the selected tests only, and an exclusion that matches no point of
theirs fails as well.

Cost. Measured side by side (the same tree built into two build folders with and without
``--coverage``, three jobs each, at the same time, on the shared 8-core machine at a load of 17 to
56; seeds run in pairs at the same moment, CPU time of the simulation):

- builds: RF-control two-die testbench 376 s of CPU time without and 465 s with (+24 %),
  ``phy_pair_skew`` 169 s and 231 s (+37 %), ``crc_random`` 58 s and 62 s (+7 %); the verilation
  took the same time (89 s and 89 s, 101 s and 104 s of wall time): the cost is in the C++
  compile of the counters. The Baseband-DFE build was not compared: at that load its instrumented
  compile exceeded the 1,800 s build time-out (it was completed later with ``--build-timeout``).
- seeds: ``bringup_rfctl`` seeds 1 to 3 5.61, 5.04, 5.33 s without and 7.34, 6.56, 7.27 s with
  (+30 to +36 %); ``regs_top`` seeds 1 and 2 11.65 and 11.91 s, 15.33 and 18.23 s (+32 %, +53 %);
  ``phy_pair_skew`` seeds 1 and 2 10.99 and 8.98 s, 14.49 and 14.36 s (+32 %, +60 %; that bench
  has no covergroup, so its cost is the line and branch counters of the logical PHY);
  ``bringup_bbdfe`` seed 1 24.83 s and 32.70 s (+32 %); ``crc_random`` under 1 s either way.

So instrumentation costs about a third more CPU time in the simulations and a quarter more in the
two-die builds. That is the cheapest correct scheme of those considered: a separate coverage run
builds and runs the suite twice (+100 % or more); instrumenting only some seeds needs a second
build of every testbench (the builds are about a third of the suite's CPU time, so a second build
costs more than the counters save); leaving the covergroups out (``--coverage-line`` alone) does
not collect the test plan's cover points, and leaving the RTL's hot blocks out would not measure
them. On the figures of the last CI run (README), about +30 % on the 37 min 47 s of ``make test``
on two cores gives about 50 min, and about 12 to 21 min on 8 cores, inside the 100-minute limit
and the 30-minute aim; both are estimates, not runs (section "CI" has the budget of the CI command
with coverage). The report
itself (``make coverage`` over the data files of 71 seeds, at a load of about 50) took 37 s of wall
and 11 s of CPU time.

CI
--

``.ci/run`` (on a fresh clone, empty ``HOME``; CI stops a run at 120 minutes) installs what it
needs, checks the tools and runs ``make ci`` on every core it may use: ``make lint``, ``make test
COVERAGE=1 SEEDS=ci``, ``make elab``, ``make coverage SEEDS=ci``, ``make formal``, ``make
mutants``, one after the other (each uses ``JOBS`` processes; ``scripts/ci.sh``). The suite is
built once, instrumented, and ``make coverage`` reads the data of those seeds; ``make mutants``
takes the unmutated runs of its two-die mutants from the pass records of that ``make test``
(section "Mutants"), so it runs after it on the same ``BUILD``. The aim is 30
minutes on 8 cores; the limit is 100 minutes on 2 cores (``taskset -c 0,1 bash .ci/run``), since a
later machine may have only 2.

Seed tiers
~~~~~~~~~~

Every test keeps at least one seed in CI. The CI tier (``SEEDS=ci``) runs a test's ``CI_SEEDS``,
or its first seed where it has none; ``make test SEEDS=all`` runs every seed of ``SEEDS`` (the
run before a release). What CI skips, and why:

- every seed of the unit-test benches runs (all of ``dv/tests`` but ``top``: about 2 CPU-minutes
  of simulation in all), but for the two packer benches whose seeds take about a minute each,
  ``pack_arb_weights`` and ``pack_unpack_random``, which run seed 1 (their seeds 2 and 3 took
  208 s in the reference run of section "CPU budget", and on its data reach no RTL point, bin or
  cover property that the CI tier misses without them);
- the tests that measure a target run seed 1, like the others: ``wr_4k_throughput``,
  ``perf_stream``, ``err_cost_f256``, ``train_retrain_repair_rfctl``, ``train_retrain_lane_m4x16``,
  ``_m1x64`` and ``_m2x16`` (the full tier runs their seeds 2 as well). Each seed of such a test
  enforces the target on its own (the test fails when its figure misses), so seed 1 keeps every
  target checked on every CI run; their seeds 2 took 859 s with coverage in the last CI run
  (``err_cost_f256`` alone 428 s) and measure the same figure on other random values, which the
  full tier keeps doing. On the reference run's data (section "CPU budget"), merged with and
  without those eight seeds (seed 3 of ``err_directed_f68`` included, below), they hit no
  covergroup bin and no cover property that the other CI seeds miss, and 9 of the 4,197 RTL line
  and branch points (3,921 reached with them, 3,912 without; among them ``dnb_lsm_px.sv:257``,
  ``dnb_phy_rx_frame.sv:90``, ``dnb_retry_engine.sv:126``, ``dnb_sb_err_merge.sv:76``), which the
  full tier still reaches;
- the known-failing tests keep the seed that fails, beside a passing one where there is one:
  ``train_lane_ber_rfctl`` 1 and 5 (skips 2 to 4 and 6 to 12; its twelve seeds sample a
  probabilistic failure, about 5e-4 per alignment, which the full tier keeps measuring),
  ``pm_abort_bbdfe``, ``train_sb_delay_retrain_bbdfe`` and ``wconv_perf`` seed 1;
- every other top-level test runs seed 1 and skips the others (seed 2, or 2 and 3): the seeds of
  one random test draw the same kinds of stimulus with other values, so a second and third seed
  mostly repeat what the first covers at a full seed's cost (``err_directed_f68``, which also
  ran seed 3 while that seed was a known failure, runs seed 1 since it passes: 195 s less); on the
  timing table of the last full run the CI tier was about half of the full tier's simulation
  time (76 of 144 minutes of seed wall time).

A seed that only the full tier runs is not run by CI: a regression that only such a seed shows is
found by the next ``make test SEEDS=all``. A mutant's seed must be in its test's CI tier (the
unmutated seed is then checked by every CI run); every row of ``dv/mutants/mutants.tsv`` uses seed
1.

CPU budget
~~~~~~~~~~

CI must finish in 100 minutes on two cores (``taskset -c 0,1 bash .ci/run``) and stops at 120:
with both cores busy the whole time that is 200 CPU-minutes, and the figure to reach is about 170
CPU-minutes (10,200 CPU-seconds), which leaves a margin for the cores' idle moments and for new
tests. CPU time is the user and system time of all processes of a target, as ``scripts/ci.sh``
prints it.

What the CI command costs now, on a machine otherwise idle. ``taskset -c 0,1 bash .ci/run`` on
commit b3e986b (2 cores, 2 jobs) took 101 min 1 s of wall time and 196 CPU-minutes: ``make lint``
275 CPU-seconds, ``make test`` 9,273 (58 builds 3,504, 266 seeds 5,767), ``make elab`` 576,
``make coverage`` 11, ``make formal`` 85, ``make mutants`` 1,566; the two cores were busy
throughout but in the mutants (1.75 on average). That is **over** the 100-minute limit by about
one minute, inside CI's 120-minute stop. On 6 cores (``taskset -c 2-7``, commit 84d95df, beside
a 2-core run on the other two) it took 37 min 9 s and 184 CPU-minutes. The earlier figures of
about 400 CPU-minutes were of runs on a machine loaded with layout and synthesis, where the same
work costs about twice the CPU time; the levers below were measured under such load, each pair
side by side: their CPU-seconds are those of the loaded machine.

Levers measured for the two-core figure (shared 8-core machine, load 17 to 24 throughout, each
pair of runs side by side at the same moment with 2 jobs each, but where a row says otherwise;
six of seven RF-control seeds took 0 to 13 % less CPU time there than their wall time in the
reference run on idle cores, but one seed took 47.0 and 63.9 CPU-seconds at two moments of the
same load, so only runs side by side compare):

.. list-table::
   :header-rows: 1
   :widths: 18 64 18

   * - Lever
     - Measured
     - Verdict
   * - Coverage kinds of the test builds
     - the builds use ``--coverage-line --coverage-user`` (not ``--coverage``, which adds toggle
       and expression coverage); the coverage file of ``bringup_rfctl`` seed 1 holds line (2,251),
       branch (2,780), covergroup (569) and user (27) points and nothing else: no toggle counter
       to remove
     - nothing to take
   * - clang 14 instead of gcc 12 (Debian's ``clang`` here; Verilator's makefile with ``CXX``
       and ``LINK`` set to it, C++20 coroutines, clang's precompiled headers)
     - RF-control two-die instrumented build (the build of ``make test COVERAGE=1``): 520 against
       509 CPU-seconds; its seven seeds (``bringup_rfctl``, ``pm_l2``, ``pm_l2_param``,
       ``train_sb_stale_rfctl``, ``rra_mailbox``, ``mixed_both_rfctl``, ``err_linkerror_f68``)
       246 against 243 CPU-seconds, every log and the coverage file the same; the unit benches
       ``regs_apb`` and ``regs_apb_rfctl``: builds 159 against 93 CPU-seconds, four seeds 6
       against 11
     - not taken: no gain on the two-die builds and seeds, and the unit builds lose more than
       their seeds gain
   * - C++ optimization
     - ``-O2`` measured before (section "Tests": 9 % faster seeds, 60 % more per-cycle compile);
       ``-O0`` for a unit bench: ``regs_apb`` 40.1 against 46.1 CPU-seconds of compile with the
       runtime (13 %), while two-die seeds at ``-O0`` run 3.3 to 4.5 times longer
       (``bringup_rfctl`` 41.5, ``mixed_both_rfctl`` 69.6, ``rra_mailbox`` 337.1 CPU-seconds
       unmutated on the mutants' ``-O0`` base against 12.8, 20.7 and 75.3 in ``make test``);
       ``gcc -ftime-report`` on the largest per-cycle group of the RF-control build (155.5 s):
       no pass over 6 % (combiner, register allocation, inlining 5 to 6 % each), parsing 8 %
     - no change
   * - Builds shared through plusargs
     - no two builds differ only by defines: the ``VFLAGS`` that differ are ``-G`` parameters
       that choose a configuration at elaboration (packer, F68 ring, margin, PHY pair and width
       converter benches), and the two-die file lists each define their configuration
     - nothing to share
   * - One class for both dies of a pair (``no_inline -module dnb_d2d_rfctl``)
     - on the RF-control instrumented build: compile 604 against 509 CPU-seconds (the two
       builds one after the other, load about 20 each); the seven seeds above side by side (load
       15 to 19) 291.6 against 301.3 CPU-seconds, 3 %, within the spread of a single seed there
       (``train_sb_stale_rfctl`` 45.9 against 53.9, ``mixed_both_rfctl`` 18.9 against 17.7),
       every log the same
     - not taken: the compile is not smaller, and the seeds gain 3 % at most
   * - Two-die mutants in a unit bench
     - ``m28`` (``rtl/rx_bridge/dnb_rx_evt_cdc.sv``) has its line in the ``rx_evt_reports``
       bench, which lets it survive (``scripts/mutants.py m28`` with the row pointed at
       ``events/rx_evt_reports``); ``m20`` likewise in the LTSM benches (below)
     - stay on the two-die tests
   * - Two-die mutants compiled at ``-O1``
     - a killed mutant's seed stops at the first failure: of the eleven two-die mutants run
       here, five stopped within 22 s of wall time at ``-O0`` and six took 66 to 290 s
       (``m02`` 290, ``m18`` 181, ``m28`` 143); ``m20`` and ``m28`` change the model's header and
       so recompile all 48 groups, the others 1 to 5 groups. The ten run together
       (``scripts/mutants.py m02 m03 m04 m10 m12 m15 m18 m20 m27 m28``, 2 jobs) took 2,799
       CPU-seconds, of which 760 the unmutated baselines at ``-O0`` that ``make ci`` takes from
       ``make test``'s pass records; the unmutated base build took about 425 CPU-seconds
       (``scripts/mutants.py m07`` on a fresh build folder, 590 in all). At ``-O1`` the late
       seeds would take about a quarter of their time (about 500 s of wall time less), and the
       base build and every recompile, the two full ones included, longer
     - not taken; the ``-O1`` variant was not measured
   * - Shorter Baseband-DFE error tests
     - ``err_ack_f256`` runs 10,000 writes and ``err_directed_f256`` and ``err_random_f256``
       5,000 so that the traffic outlasts their cases (each test fails when it does not:
       5,000 writes were too few for ``err_ack_f256``); no run shows a shorter stimulus
       reaching every case
     - not shortened
   * - Where a two-die seed's time goes
     - ``perf record`` on ``err_linkerror_f68`` seed 1 (instrumented RF-control build, 15,464
       samples): 29 % in the evaluation of triggers, nearly all of it the value-change compare,
       after every evaluation step, of the 124 members of the AFE and clock interfaces that
       the test classes write through their virtual interfaces (Verilator 5.052 keeps a copy
       of each such member and compares it), the per-lane knob arrays holding
       ``MAX_LANES`` entries (20 on the RF-control pair, 140 on a pair with a Baseband-DFE
       die); 43 % the design and its checkers, 10 % the runtime, 7 % the test classes, the
       agents and the scoreboard, 7 % the evaluation loop, 4 % sampling for the assertions.
       On ``bringup_bbdfe`` seed 1 (instrumented Baseband-DFE build, 21,365 samples) the
       triggers take 17.8 % (the design is larger there, the knob arrays longer), the design
       and its checkers 65 %, sampling for the assertions 3.7 %, the test classes 2.5 %. With
       the compares of the 112 AFE members cut by hand out of the generated C++ of the
       RF-control build (an experiment, not a fix: a knob changed during a run would no longer
       wake the logic that reads it), five seeds ran side by side with identical logs in 13 to
       23 % less CPU time: ``bringup_rfctl`` 12.5 against 14.3, ``err_linkerror_f68`` 23.7
       against 29.0, ``mixed_both_rfctl`` 18.1 against 21.6, ``train_sb_stale_rfctl`` 35.4
       against 43.4, ``pm_l2`` 52.0 against 67.9 CPU-seconds.
     - the largest lever left (below); not taken in this change

Two cores: the run above misses the limit by about one minute of wall time, about 2 CPU-minutes
with both cores busy; the AFE-knob lever below is projected at 10 to 20 of the 96 CPU-minutes
of seeds (not taken, not measured on this tree).

What remains, largest first:

- The knobs of the AFE channel model: moving the knobs that the test classes write out of the
  interface (into an object or a package variable that the model reads each cycle, so that no
  value-change trigger compares them) would save what the experiment above shows, 13 to 23 % of
  an RF-control seed and probably less of a Baseband-DFE one, about 20 to 30 CPU-minutes of the
  last run's 170 of top-level seeds. It
  changes the channel model, the interface and every test that writes a knob (46 files), so
  every top-level test must be run again with it.
- The six instrumented two-die builds (about 110 CPU-minutes) and the coverage counters' share
  of every seed (about a quarter of the seeds' time, section "Coverage"): both are what the
  coverage target needs; the one build lever left is the shared class above.
- The mutants (49 CPU-minutes): the eleven two-die mutants each verilate the RF-control
  testbench (about 60 CPU-seconds) and recompile their groups; the nineteen unit-bench mutants
  each rebuild their bench (eight of them ``regs_apb``, three ``phy_pair_skew``).

Earlier cuts. The reference for the cuts in place is an earlier run of ``.ci/run`` on a fresh
clone with 8 idle cores (8 jobs): 53 min 43 s of wall time and 19,826 CPU-seconds (330
CPU-minutes) on a tree with 45 builds. The changes below were measured on the shared 8-core
machine at a load of 25 to 35: CPU time is inflated there, so each change was judged from two
runs side by side or from the reference run's own figures, and the totals are the reference
minus what each change removes.

.. list-table::
   :header-rows: 1
   :widths: 12 11 57 10

   * - Target
     - Reference
     - Change and how it was measured
     - After
   * - lint
     - 332
     - none; ``make lint BUILD=build JOBS=2`` on this tree: PASS, 59 checks, 350 CPU-seconds
       (loaded)
     - 332
   * - test: builds
     - 6,114
     - none (45 builds; the six two-die builds are 4,773 of them)
     - 6,114
   * - test: seeds
     - 8,157
     - CI tier (section "Seed tiers"): seed 2 of the seven tests that measure a target, seed 3
       of ``err_directed_f68`` and seeds 2 and 3 of two packer benches leave the tier; their
       seed times in the reference run: 859, 195 and 208 s
     - 6,895
   * - elab
     - 984
     - one read per target for both checks (``scripts/elab.sh``), measured: ``make elab
       BUILD=build JOBS=2`` on this tree, PASS, 12 checks, 773 CPU-seconds (755 user, 18 system)
       at a load of 27 to 38 against the reference's 984 on idle cores. Per target (Yosys user
       time, one run against the reference's two): Baseband-DFE 277.2 against 344.9,
       RF-control 49.9 against 69.0, the test configurations 185.6, 156.4 and 66.0 against
       239.9, 198.0 and 83.6, the common cells 0.4 against 0.9 (21 % less in all), with the same
       counts of clock-gate latches (761, 281, 99, 761, 537, 361), of problems (0) and of
       undriven nets (0) in each mode as the reference
     - 773
   * - coverage
     - 20
     - none
     - 20
   * - formal
     - 201
     - none; ``make formal BUILD=build JOBS=2`` on this tree: PASS, 14 proofs, 219 CPU-seconds
       (loaded)
     - 201
   * - mutants
     - 4,016
     - the two-die baselines taken from ``make test``'s pass records (section "Mutants"): 773 s
       of simulation in the reference run (its six baseline logs); ``ccache`` for the unit-bench
       mutants and the unmutated two-die build: ``scripts/mutants.py m05 m08 m29`` took 18.7
       CPU-seconds with it and 69.8 without (``CCACHE_DISABLE=1``, run right after, 2 jobs, load
       about 34), 17 s per build, taken for the 19 unit-bench mutants and the base build
       (estimate)
     - 2,903
   * - all
     - 19,826
     -
     - 17,238

That was 287 CPU-minutes on the reference run's tree; the tests added since (module failover,
FEC, margin, one more two-die build) brought the last run to 408.

The cuts in place, each with its reason:

- seeds: the CI tier (section "Seed tiers"), about 68 CPU-minutes of simulation with coverage
  that CI does not run on the full tier's figures, and 21.0 more with the seeds 2 of the target
  tests, seed 3 of ``err_directed_f68`` and seeds 2 and 3 of two packer benches;
- nothing else is cut: no test, no mutant, no proof, no lint or elaboration check is dropped, and
  no test is shortened. The mutants' baselines are the unmutated runs of ``make test`` on the
  same tree, and each target is checked by both elaboration modes as before.

Earlier levers considered and not taken, with the reason:

- The die top as one class shared by both dies of a same-configuration pair: Verilator inlines
  both dies into the testbench's top class, so the generated C++ holds the design twice; a
  control file with ``no_inline -module`` for ``dnb_d2d_rfctl`` and ``dnb_d2d_bbdfe`` keeps one
  class for both. On the RF-control testbench (the flags of the instrumented test build, 4
  groups) the generated C++ went from 90.4 MB to 64.8 MB (the per-cycle part from 53.4 to
  40.6 MB; verilation 60.0 and 56.3 CPU-seconds), but the compile did not shrink with it: the
  last per-cycle group took 150.5 CPU-seconds for 11.0 MB inlined and 146.9 for 8.6 MB with the
  shared class (the two compiled side by side, load about 35), about 730 against 690
  CPU-seconds for the whole per-cycle part, 5 %; measured again with the seeds in the table
  above. Not worth a change to every two-die build.

- One build for the three test configurations of the parameter range (about 38 CPU-minutes with
  coverage in the reference run, for 16 CI seeds of 9 minutes): their ``FILES`` differ
  (``dv/tb/tb_m4x16.f`` and the others each define the configuration that ``dnb_tb_cfgs_pkg``
  selects at compile time), and one build of the three would hold the three designs, about the
  code of three builds, since the design is most of the generated C++ (in the RF-control
  testbench's, the classes of the tests, agents, model and scoreboard are 4 %).
- A unit bench for a two-die mutant: ``m20`` (``rtl/ltsm/dnb_ltsm_results.sv``) has its line in
  the LTSM unit benches (``m28`` in ``rx_evt_reports``, table above), and ``ltsm_bringup``,
  ``ltsm_early_msg`` and ``ltsm_timeout`` seed 1 each let it survive (``scripts/mutants.py m20``
  with the row pointed at each, then restored); it stays on ``train_speed_degrade_rfctl``.
- Lint and elaboration duplicates: the slang check of a design and that of its testbench read the
  same RTL, but a slang check takes about 8 s; the one duplicate that cost more, the two reads of
  each design by ``make elab``, is removed above.


Run times
---------

Figures of this flow, measured on the shared 8-core machine with other work running: the load
average (``uptime``) is given with each. The CPU time of a process grows with that load (the same
seed of the same executable took between 0.6 and 1.85 times the CPU time of the earlier run,
depending on what ran beside it), so changes are judged from runs side by side (above) and the
totals of whole runs only where they differ by more than that.

``make test`` with 8 jobs, fresh build folder, 248 seeds, all passing
(``make test BUILD=<folder> JOBS=8``):

- before (the runner with its previous scheduling and every build split into parallel units; load 20
  to 27): wall 1089 s; CPU 1772 s in the 33 builds (the 30 unit-test builds 735 s) and 2733 s in the
  simulations. The Baseband-DFE build was done at 319 s (verilation 79 s, C++ 237 s) and its longest
  seeds (``err_cost_f256``) started at 575 s; the RF-control build was done at 191 s.
- after (load 9 to 17): wall 1170 s; CPU 1600 s in the builds (the unit-test builds 491 s, the three
  two-die builds 1109 s) and 3513 s in the simulations, which run the same executables as before
  (the difference is the spread). The Baseband-DFE build was done at 336 s (verilation 146 s, C++
  190 s), the RF-control build at 256 s, the mixed-pair build at 514 s (its compile waited from 106
  s to 294 s for the Baseband-DFE compile, and the seeds of the two large builds waited for it in
  turn, its expected chain being longer than any seed's); the seeds started at 419 s, the longest
  first, and from 450 s to the end every one of the 8 slots held a task (7.9 on average in the last
  30 s), the small builds and short seeds filling the end. The processes of the run used at most 3.5
  GiB together (resident memory summed over the run's process tree every 2 s). Every one of the 248
  seed logs is the same as before but for the Verilator wall and CPU report. A run of the same tree
  before the compile of a smaller build yielded to the Baseband-DFE compile (load 13 to 17) took
  1212 s, 1475 s of CPU in the builds (unit-test builds 367 s) and 3391 s in the simulations, with
  the Baseband-DFE build done only at 547 s; at most 4.2 GiB.

- after, on the tree with the later work merged (107 tests, 257 seeds, all passing; load 8 to
  17): wall 1222 s; CPU 1543 s in the builds and 3087 s in the simulations; at most 3.2 GiB. The
  RF-control build was done at 343 s, the Baseband-DFE build at 537 s, the mixed-pair build at
  760 s; the seeds started at 490 s (their logs differ from the earlier ones where the merged
  work changed the tests and the design), and from 690 s to the end every slot held a task.

Two cores (``taskset -c 6,7``, ``dv/tests/phy``, ``packer``, ``crc`` and ``retry``, 9 builds and
29 seeds, load about 10): both slots held a task in every 30 s of the run but its last 19 s
(``BUILD/schedule.txt``).

``make lint`` (3 jobs, load about 11): wall 61 s, CPU 89 s in 40 checks. The run is bound by its
longest check, Verilator ``--lint-only -Wall`` of the Baseband-DFE configuration (60 s there; run
alone with ``--stats``, 46.5 s of wall and 44.2 s of CPU time, of which parameter elaboration 12.6 s
and loop unrolling 8.3 s), which starts first; then Verilator on RF-control (20 s) and slang on
``tb_mixed`` (8 s). The only check that ran twice, slang on the one build that
``phy_align_phase_rfctl`` and ``phy_pair_skew_rfctl`` share, now runs once.

``make elab``: in the last CI run (8 jobs, 8 idle cores) 984 CPU-seconds in 12 Yosys runs, two
reads per target (flat, then with the hierarchy kept); Baseband-DFE 169.8 and 175.1 s of user
time, about a fifth of each in ``read_slang`` and two fifths in ``check``, RF-control 34.9 and
34.1 s, the test configurations 40 to 121 s each, the common cells under 1 s. One read per
target for both checks: RF-control 51.9 s of user time in one run (2 jobs, load about 30, against
the 69.0 of its two runs), Baseband-DFE 277.2 s (load 30 to 38, against 344.9), with the same
counts of clock-gate latches (761, RF-control 281, common cells 99), of ``check`` problems (0)
and of undriven nets (0) in both modes as the two reads gave; on five
small designs with a planted fault each (a latch, an undriven bit, two submodules driving one
net, a loop through a submodule) and a clean one, the script with two reads and the one with one
read gave the same verdict in each mode (the loop fails flattened only, the clean design
passes). The targets run in parallel, the Baseband-DFE one first (their order in
``lint/targets.txt``).

Formal proofs
-------------

``dv/formal/`` holds one harness (``dnb_<block>_formal.sv``) and one SymbiYosys file
(``dnb_<block>.sby``) per block; a ``.sby`` file's tasks are the parameter sets, each a proof of
its own. Every proof runs in ``prove`` mode: k-induction (``smtbmc yices``) or property-directed
reachability (``abc pdr``); no proof is a bounded check alone. The FIFOs' storage entries run on
clock-gated copies of their clock (``dnb_clk_gate``, its latch-and-AND model, since the proofs do
not define ``DNB_ASAP7_CELLS``), so both FIFO proofs read the clock-gate wrapper and run in
``multiclock`` mode, where the gated clocks and the latch are modelled as they simulate
(``dnb_fifo_sync`` d8 takes about 3 minutes). Yosys reads the RTL and the
harness with ``read_slang``, whose formal flow takes immediate assertions and assumptions only:
every property is one expression in an immediate ``assert`` (in an ``always_comb`` guarded by the
reset), and the same property is a concurrent SVA in the block's bound checker
(``dv/assertions/``), which every simulation with the checkers compiled in runs. ``read_slang``
has no ``$anyconst``: a value fixed for a run (the tracked requester or entry) is a register that
loads itself and so keeps its free initial value. Assertions named ``l_*`` are strengthening
lemmas of the induction (relations between the design's registers and the harness's model);
they are proved like the others. Every harness starts in reset; the single-clock harnesses let
reset come again at any cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Proof (harness)
     - Parameters, engine
     - Properties
   * - ``dnb_rr_arb``
     - N 2, 3 (the shipped uses), 5; PDR
     - grant one-hot or zero, only to a requester, non-zero with a request; fairness: a
       requester that keeps requesting sees at most N - 1 used grants of others
   * - ``dnb_wrr_arb``
     - N 3 with 8-bit weights (the packer's use), k-induction; N 4 with 3-bit weights, PDR
     - as ``dnb_rr_arb``, weights free and changing at any cycle; fairness bound
       (N - 1) * (2**WEIGHT_W - 1) used grants of others
   * - ``dnb_fifo_sync``
     - DEPTH 2 and 8 (shipped), 5 (pointer wrap below a power of 2), 4-bit words; PDR
     - occupancy within 0..DEPTH, no write when full, no read when empty, ``wr_ready`` whenever
       not full, ``count`` equal to the occupancy, read side held, order of a tracked word
   * - ``dnb_skid_buffer``
     - 4-bit words; PDR
     - at most two words, ``in_ready`` and ``out_valid`` exact, output held, order of a tracked
       word
   * - ``dnb_credit_counter``
     - WIDTH 8 with MAX_CONSUME 1 (shipped) and 2; k-induction
     - ``available`` equal to an integer model (never below zero, never above the pool) and
       ``error`` equal to the model's flag; in non-saturate mode a correct caller is assumed
   * - ``dnb_fifo_async``
     - DEPTH 4, 2 synchronizer stages (RF-control's crossings); two free clocks
       (``multiclock on``); k-induction
     - each gray pointer changes by at most one bit per edge of its clock; each synchronized copy
       lags its pointer by no more than the stored words or the free entries; ``wr_ready`` only
       with a free entry and ``rd_valid`` only with a stored word (neither flag wrong in the
       unsafe direction); order of a tracked write
   * - ``dnb_retry_tx_ctrl``
     - RF-control (16 flits) and Baseband-DFE (64); k-induction
     - against a sequence-space model from chapter "Die-to-die adapter": at most retry_flits
       outstanding, writes only with a free entry and at entry next mod retry_flits, never a
       write and a read in one cycle, reads only of outstanding entries, ``retry_empty`` exact,
       and a tracked entry holding an unacknowledged flit never written; the one environment
       rule is a flit format fixed between link resets (NONE during one)

``scripts/formal.py`` runs ``sby -f -d BUILD/formal/<proof>`` per proof and passes a proof only
if sby exits 0 and its status file says ``PASS``. ``FAIL``, ``UNKNOWN`` (an induction that did
not close), ``ERROR``, a time-out (``--timeout``, 900 s of wall time per proof) or a missing tool
fails it and the run; a run that finds no proof fails. It closes with ``formal: PASS (N proofs;
wall ..., cpu ...)``. Each harness was checked to fail on a planted fault of its block (a binary
instead of a gray pointer, a wrong full pattern, a write accepted while full, a skid buffer
``in_ready`` that follows ``out_ready``, a saturating clip to one below the pool, a mask that
never moves, a turn one use too long, a retry write with the buffer full): every one gave
``FAIL`` or ``UNKNOWN``.

Mutants
-------

``dv/mutants/mutants.tsv`` is the one table of planted faults: one-line changes to RTL lines drawn
once with ``shuf`` (the command and seed are in the table's header), half of them in control
logic (conditions and assignments with a logical, comparison or select operator), half in other
assignments. Each row names the test that catches it and the seed. These faults are deliberate
bugs planted in a copy under the build folder, never in the product.

For each row ``scripts/mutants.py``:

- finds the row's anchor within 60 lines of the recorded line: the line whose text, without
  leading and trailing blanks, equals the old text and, where the row's ``context`` column is not
  empty, whose next line's text equals the context (for an old text such as ``if (!rst_n) begin``
  that a file holds more than once). An anchor found there more than once is an error, since the
  mutant may not sit on the drawn line, and so is one not found (the table no longer matches the
  RTL) and a row whose new text equals its old text; the fault replaces the old text in that
  one line;
- copies ``rtl/``, ``dv/`` and ``sw/`` to ``BUILD/mutants/<id>/tree`` by hard links and writes
  the mutated file anew there (the tree itself is never written);
- builds the test's bench as ``scripts/run_tests.py`` does (same Verilator and compiler options,
  ``test.cfg``'s ``TOP``, ``FILES`` and ``VFLAGS``): unit benches as one compile unit; two-die
  benches incrementally, from an unmutated build of the same bench in ``BUILD/mutants/base/``
  (made once, reused while ``rtl/``, ``dv/`` and ``sw/`` are unchanged and updated file by file
  when they change), into which only the generated files that the mutant changes are copied
  before ``make``;
- runs the one seed (which must be one of the test's ``SEEDS``, so that ``make test`` runs it
  unmutated) with the runner's plusargs and the test's ``TIMEOUT``. Two-die benches are compiled
  without optimization (``-O0``; the compile of a mutant costs more than its seed) in 48 groups
  of generated files, so that a mutant recompiles only the groups it changes; their seeds get
  three times the ``TIMEOUT``, and each test and seed is first run on the unmutated build, where
  a failure is an error of every mutant that uses it. That unmutated run is skipped where
  ``make test`` has already passed the same test and seed on a tree of the same content: the
  runner writes, beside every seed that passes, ``BUILD/tests/<group>/<name>/seed<N>.pass`` with
  the digest of ``rtl/``, ``dv/`` and ``sw/`` (names and contents), and ``scripts/mutants.py``
  takes a record of its own tree's digest as the unmutated pass (``BASELINE ... PASS (make test
  on this tree, ...)``). In ``make ci`` every mutant's seed is in its test's CI tier and ``make
  test`` runs before ``make mutants`` on the same build folder, so the two-die baselines (773 s of
  simulation in the last CI run) are never run twice; run alone, or on a changed tree, the script
  runs them as before. The unmutated run of ``make test`` is of the instrumented build compiled
  at ``-O1`` where the base build is plain and at ``-O0``: the same sources, verilated with the
  same options but the coverage counters, so a seed's result does not depend on which one runs it
  (the reference run's six baselines passed on the base build as their seeds did in ``make
  test``);
- compiles through ``ccache`` with the cache of ``make test`` (``BUILD/ccache``, where ``ccache``
  is installed), so that the Verilator runtime of a unit-bench mutant or of an unmutated two-die
  build is taken from the cache instead of compiled again (a two-die mutant's recompile, whose
  runtime objects come with the copy of its base, does not use it: its files always miss).

A mutant is killed when the seed fails as ``make test`` judges a seed: a non-zero exit code, a
line with ``TEST FAILED``, ``%Error`` or ``%Fatal`` (the testbench's cycle watchdog and every bound
checker end that way), or no ``TEST PASSED`` line. A build failure, a wall-clock time-out or an
anchor not found, or found more than once, is an error, never a kill. A survivor fails the run
unless its row says ``waived: <reason>``; more than two waivers fail it too. The run prints one
line per mutant (``KILLED``, ``SURVIVED``, ``WAIVED`` or ``ERROR``, the line, test, seed, wall
time and the failure the test reported) and closes with ``mutants: PASS (...)`` or
``mutants: FAIL (...)`` with the wall and CPU time of the run.

Gate-level checks
-----------------

``make gates CONFIG=rfctl BUILD=<build> JOBS=<n>`` runs ``scripts/gates.sh`` on the mapped
netlist of ``make synth`` (``<build>/synth/rfctl/results/asap7/dnb_d2d_rfctl/base/1_2_yosys.v``)
and fails at once when the netlist, a tool or the platform's cell models (``$FLOW_HOME``) are
missing, or when the netlist uses a sequential cell without a project model. Outputs below
``<build>/gates/rfctl/``. Two checks, each printing ``PASS`` or ``FAIL`` with its log:

- Verilator, two netlist dies: the two-die testbench of the configuration (``dv/tb``, its
  define) with the RTL replaced by the netlist, its packages kept (``rtl/pkg/pkg.f`` and every
  other ``*_pkg.sv`` of the configuration's file list, which test classes name). The netlist is
  first flattened by Yosys onto the logic of its cells (``proc`` for the sequential models'
  processes, ``flatten``, then ``opt_clean -purge`` for the cells that drive nothing and the
  internal net names; no logic optimization): the
  platform's combinational cell models (``verilog/stdcell`` of the ASAP7 platform, copied
  without their specify blocks and UDP tables, which Yosys does not read; the cell functions are
  their gate primitives) and the project's models of the sequential cells
  (``dv/models/asap7/DFF*.v``, ``ICGx1_ASAP7_75t_R.v``), with the memory macros kept as black
  boxes for the project's macro models. The reason: Verilator's instance inlining (V3Inline)
  counts the instances of a cell's module once per instance by walking a list, quadratic in the
  instances of one cell type (about 55,000 of each of the two most used types per die): on cuts
  of the netlist read as written, that stage took 9 s for 20,000 cells and 115 s for 40,000,
  and the verilation of the whole netlist spent 97 % of its first 7 minutes of CPU time in that
  loop before it was stopped. The bound
  checkers and coverage binds are left out (they name RTL modules). It runs one top-level test,
  by default ``f68_wr_rfctl`` (bring-up with lane skew, then random AXI4 writes both ways checked
  by the scoreboard against the reference model, and the link counters) with ``GATES_WRITES``
  (24) writes per direction, seed ``GATES_SEED`` (1); ``GATES_TEST`` picks another test. Run
  flags as ``make test`` (random initial values, ``-x-assign unique``), no tracing; the log
  gives the wall time, CPU time and peak memory of the flattening, the verilation (``--stats``
  per stage in the object folder) and the C++ build.
- Icarus, one die from X: ``scripts/gate_xcheck_tb.py`` writes a testbench from the netlist's
  port list; the die alone, on all the platform's cell models (UDPs included, ``-gno-specify``)
  and the macro models, starts with every flop and latch at X, gets its clocks, the four resets
  asserted for 20 pclk cycles and released, and every other input at 0 (``afe_tx_strobe``, the
  lock inputs and every valid and ready included). After 200 ns more, on 200 lclk falling
  edges, every control output is checked bit by bit: any X or Z fails, with the port and bit.
  Data outputs (AXI and AXI-Stream payload fields, APB read data and error, the AFE data lanes)
  are listed in the log and not checked.

``GATES_ONLY=verilator`` or ``icarus`` runs one of the two, ``GATES_TIMEOUT`` (7,200 s) limits
each simulation. What was run and its results: chapter "Synthesis constraints and flow settings",
section "What was run".

What the checks do not check
----------------------------

- Lint does not define ``SYNTHESIS``; the synthesis-only code (RAM macro instances) is read only
  by ``make elab``. Comment lines over 100 columns are not reported.
- Elaboration does not synthesize, map or time the design, and treats the RAM macros as black
  boxes. It reports a continuous ``'x`` assignment as an undriven net.
- Tests check what their testbenches assert; the runner only judges the exit code, the markers
  in the log and the time-out.
- The formal proofs cover the blocks and properties of section "Formal proofs" at the parameters
  listed there, not every parameter value, and no proof models metastability.
- A killed mutant shows that its one test fails on it with its one seed, not that every fault of
  that line is caught.
- Coverage counts what the seeds executed, not what they checked: a reached line can still be
  wrong; and it counts no toggle, expression or FSM coverage.
