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
  Yosys reads every design target of ``lint/targets.txt`` with ``read_slang`` (``SYNTHESIS``
  defined) twice, flattened and with the hierarchy kept, and fails on a latch other than the
  clock gate's, a combinational loop, an undriven or a multiply driven net; with the hierarchy
  kept, every module instance is checked on its own, so a net that two modules drive through
  their ports fails. ``JOBS`` Yosys runs at a time.

``make formal``
  SymbiYosys proofs of the small control blocks (``scripts/formal.py``, section "Formal proofs"):
  every task of every ``dv/formal/*.sby``, ``JOBS`` at a time, one line per proof with ``PASS``
  or ``FAIL``, its wall time and log; ``scripts/formal.py NAME`` runs the proofs whose name
  contains ``NAME``.

``make mutants``
  The planted one-line RTL faults of ``dv/mutants/mutants.tsv``, each in a copy of the tree and
  run against its test (``scripts/mutants.py``, section "Mutants"); ``scripts/mutants.py ID...``
  runs some of them; ``scripts/mutants.py --locate`` only checks that every row's old text is
  still found in the RTL.

``make synth CONFIG=rfctl`` (or ``CONFIG=bbdfe``)
  Synthesis of one shipped configuration with the OpenROAD flow scripts on ASAP7 and its
  post-synthesis timing report (``syn/synth.mk``; settings, constraints and results in
  ``syn/README.rst``). Not part of CI.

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
work waits. Expected times come from ``scripts/test_times.txt`` (a full run's ``test_times.txt``,
committed), overridden by the ``BUILD/test_times.txt`` of the last run in the build folder; a test
in neither is expected to take a tenth of its ``TIMEOUT`` per seed, a build 60 s. They only order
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
line in double quotes, for the points that start on those lines (the lines are taken where that
text is now, the nearest within 60 lines of ``LINE``, so an exclusion follows its code as the
RTL is edited; a text not found fails the report); ``bin`` with one or more names
``covergroup.coverpoint.bin``; ``cover`` with one or
more names ``instance.label`` of cover properties (in a name, ``*`` stands for any text). Reasons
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
``verilator_coverage`` is missing or fails, and when an exclusion has no reason, matches nothing or
matches a reached point. It merges with ``verilator_coverage --write BUILD/coverage/merged.dat``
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
built once, instrumented, and ``make coverage`` reads the data of those seeds. The aim is 30
minutes on 8 cores; the limit is 100 minutes on 2 cores (``taskset -c 0,1 bash .ci/run``), since a
later machine may have only 2.

Seed tiers
~~~~~~~~~~

Every test keeps at least one seed in CI. The CI tier (``SEEDS=ci``) runs a test's ``CI_SEEDS``,
or its first seed where it has none; ``make test SEEDS=all`` runs every seed of ``SEEDS`` (the
run before a release). What CI skips, and why:

- every seed of the unit-test benches runs (all of ``dv/tests`` but ``top``: about 2 CPU-minutes
  of simulation in all);
- the tests that measure a target keep all their seeds: ``wr_4k_throughput``, ``perf_stream``,
  ``err_cost_f256`` (1 and 2), ``train_retrain_repair_rfctl`` (1 and 2; ``_bbdfe`` has one),
  ``train_retrain_lane_m4x16``, ``_m1x64``, ``_m2x16`` (1 and 2);
- the known-failing tests keep the seed that fails, beside a passing one where there is one:
  ``err_directed_f68`` runs 1 and 3 (skips 2), ``train_lane_ber_rfctl`` 1 and 5 (skips 2 to 4 and
  6 to 12; its twelve seeds sample a probabilistic failure, about 5e-4 per alignment, which the
  full tier keeps measuring), ``err_ack_f256``, ``pm_abort_bbdfe`` and
  ``train_sb_delay_retrain_bbdfe`` seed 1;
- every other top-level test runs seed 1 and skips the others (seed 2, or 2 and 3): the seeds of
  one random test draw the same kinds of stimulus with other values, so a second and third seed
  mostly repeat what the first covers at a full seed's cost; on the committed timing table
  (``scripts/test_times.txt``) the CI tier is about half of the full tier's simulation time (76
  of 144 minutes of seed wall time).

A seed that only the full tier runs is not run by CI: a regression that only such a seed shows is
found by the next ``make test SEEDS=all``. A mutant's seed must be in its test's CI tier (the
unmutated seed is then checked by every CI run); every row of ``dv/mutants/mutants.tsv`` uses seed
1.

CPU budget
~~~~~~~~~~

What each target costs, in CPU-minutes (user and system time of all its processes), for the CI
command on this tree with coverage on and the CI seed tier, with the new tests of this release
(10 to 15 top-level tests on the existing two-die builds, one unit bench) on top. Every figure was
taken on the shared 8-core machine with other work running, which inflates CPU time: the
RF-control two-die build with coverage took 563 CPU-seconds at a load of about 35 (this
estimate's own measure, 2 jobs) against 465 at a load of 17 to 56 (section "Coverage", "Cost")
and 234 without coverage in the committed table (8 jobs, a load of about 9 to 17); the same seed
varies between 0.6 and 1.85 times (section "Run times"). So the figures are likely above what a
machine that runs CI alone uses, and are not measures of one.

.. list-table::
   :header-rows: 1
   :widths: 14 56 12

   * - Target
     - Basis
     - CPU-min
   * - lint
     - ``make lint``, 55 checks, measured on this tree (2 jobs, load about 40): 348 CPU-seconds,
       1,223 s of wall time, all PASS (section "Run times": 89 CPU-seconds for 40 checks at a load
       of about 11)
     - 6
   * - test: builds
     - ``scripts/test_times.txt`` (CPU column): six two-die builds 45 CPU-minutes (the three
       test configurations of the parameter range 28 of them, estimates), the unit-test builds
       12; plus a quarter for the coverage counters (section "Coverage", "Cost")
     - 72
   * - test: seeds
     - CI tier of the committed table: 76 minutes of seed wall time; the last full run's
       simulations (README) took 134 CPU-minutes for the table's 144 minutes, so about 71
       CPU-minutes; plus a third for the counters
     - 94
   * - test: new tests
     - 15 top-level tests of one CI seed at about a minute each plus a third, one unit bench
       build (3)
     - 23
   * - elab
     - ``make elab``, 12 Yosys runs: the 6 runs of section "Run times" took 239 CPU-seconds (the
       Baseband-DFE ones 91 and 98); the 6 runs of the test configurations, added since, are
       taken as two more Baseband-DFE pairs and one RF-control-sized pair (estimate; a run on this
       tree at a load of 45 was stopped after 16 minutes, its Yosys processes getting an eighth of
       a core)
     - 12
   * - coverage
     - ``make coverage``: 9 data files merged and read in 2 CPU-seconds here; the suite's 220
       in well under a minute
     - 1
   * - formal
     - ``make formal``, 14 proofs, measured on this tree (3 jobs, load 20 to 30): 254 CPU-seconds,
       400 s of wall time, bound by ``dnb_fifo_sync`` d8 (395 s)
     - 4
   * - mutants
     - ``make mutants``, 30 mutants, measured on this tree (3 jobs, load 20 to 45): PASS, 30
       killed, 4,791 CPU-seconds, 5,869 s of wall time (the last full run, README, 8 jobs: 3,823
       CPU-seconds). The 19 unit-bench mutants took 52 to 274 s of wall time each, the unmutated
       RF-control two-die base 1,209 s, the 11 two-die mutants 235 to 2,210 s (their recompiles:
       4 to 40 generated files, all 172 for ``m03``)
     - 80
   * - all
     - 
     - 292

On two cores, with both busy nine tenths of the time, 292 CPU-minutes take about 160 minutes:
over the 85-minute budget and CI's 120-minute stop on these figures. On 8 cores the run takes
about 55 minutes (the test target about 26 minutes, 189 CPU-minutes on 8 cores busy nine tenths
of the time; mutants about 16 as in the last full run; formal about 7, bound by one proof; elab
about 4; lint and coverage 2 or 3), against the 30-minute aim. How much less CPU a machine that
runs CI alone uses is not measured here: if it is the ratio of the RF-control build above (234
against 563 / 1.24 = 454, about half), the whole comes to about 150 CPU-minutes, about 85
minutes on two cores and 30 on eight. Neither has been run: ``taskset -c 0,1 bash .ci/run`` was not
run (the shared machine cannot give it two idle cores), nor the full suite with coverage.

The cuts, each with its reason:

- seeds: the CI tier (section "Seed tiers"), about 68 CPU-minutes of simulation with coverage
  that CI no longer runs;
- nothing else is cut: no test, no mutant, no proof, no lint or elaboration check is dropped, and
  no test is shortened.

Levers considered and not taken, with the reason:

- One build for the three test configurations of the parameter range (about 35 CPU-minutes with
  coverage, for 13 tests whose CI seeds take about 6): their ``FILES`` differ (``dv/tb/tb_m4x16.f``
  and the others each define the configuration that ``dnb_tb_cfgs_pkg`` selects at compile time),
  so they share a build only once the testbench selects the configuration at run time.
- The instrumented test build as the mutants' base: a mutant's two-die build recompiles the
  groups of generated files that differ, 4 to 8 of the 48 for most mutants but 172 files, all of
  them, for ``m03`` (its change moves the statement counts at which Verilator splits the files);
  the test build's groups are only 2 x ``JOBS`` and compiled at ``-O1`` with the counters, so each
  mutant would recompile a quarter or more of the model at a higher cost; not cheaper on this
  estimate.
- Shorter long tests (``pm_mixed``, 453 s per seed; ``f68_zero_word``, 223 s; the error tests
  with ``NUM_WRITES``): a shorter stimulus must be shown to keep what each test checks (every
  phase of a block in ``f68_zero_word``, traffic during every error case), which needs runs of
  those tests; not done.
- Lint and elaboration duplicates: none found that costs more than seconds (the slang check of a
  design and that of its testbench read the same RTL, but a slang check takes about 8 s).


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

``make elab`` (3 jobs, load about 11): wall 272 s, CPU 239 s in 6 Yosys runs; the Baseband-DFE
runs took 91 s (flat) and 98 s (hierarchy kept) of CPU time each, about a third of it in
``read_slang`` and a third in ``check``, RF-control 24 s and 19 s, the common cells under 1 s.
They run in parallel, the Baseband-DFE ones first (their order in ``lint/targets.txt``); each
reads the design once, in its own mode, so nothing runs twice.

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

- finds the old text: the line whose text, without leading and trailing blanks, equals the old
  text, nearest the recorded line within 60 lines; none, or two at the same distance, is an error
  (the table no longer matches the RTL), and so is a row whose new text equals its old text;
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
  a failure is an error of every mutant that uses it.

A mutant is killed when the seed fails as ``make test`` judges a seed: a non-zero exit code, a
line with ``TEST FAILED``, ``%Error`` or ``%Fatal`` (the testbench's cycle watchdog and every bound
checker end that way), or no ``TEST PASSED`` line. A build failure, a wall-clock time-out or an
old text not found is an error, never a kill. A survivor fails the run unless its row says
``waived: <reason>``; more than two waivers fail it too. The run prints one line per mutant
(``KILLED``, ``SURVIVED``, ``WAIVED`` or ``ERROR``, the line, test, seed, wall time and the
failure the test reported) and closes with ``mutants: PASS (...)`` or ``mutants: FAIL (...)``
with the wall and CPU time of the run.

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
