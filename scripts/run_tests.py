#!/usr/bin/env python3
"""Build and run the self-checking tests under dv/tests with Verilator.

Every folder dv/tests/<group>/<name>/ that holds a test.cfg is one test. Tests with the same TOP,
FILES and VFLAGS share one build; each test runs once per seed from it. A seed passes only if the
simulation exits 0, prints a line starting "TEST PASSED" and prints no line containing
"TEST FAILED", "%Error" or "%Fatal". The format of test.cfg, the output, the scheduling and
dv/tests/known_failing.txt are described in doc/flow.rst.
"""

import argparse
import collections
import fcntl
import fnmatch
import hashlib
import heapq
import itertools
import os
import resource
import select
import shutil
import signal
import subprocess
import sys
import termios
import threading
import time
from pathlib import Path

# Verilation: C++ for an executable with its own main; the C++ is compiled by make afterwards.
VERILATOR_FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "-x-assign", "unique",
                   "-x-initial", "unique", "-Wno-fatal", "--verilate-jobs", "1"]
# Generated C++ split into files of at most this many statements, and model functions split
# likewise, so that no single function is huge; the files are then concatenated into
# GROUPS_PER_JOB groups per job (--output-groups), so that the compile runs in parallel but each
# compiler run, which loads the model's large precompiled header, covers many files
# (doc/flow.rst).
SPLIT_FLAGS = ["--output-split", "5000", "--output-split-cfuncs", "5000"]
GROUPS_PER_JOB = 2
# C++ optimization of the generated model (make variables of Verilator's makefile): the
# per-cycle code (OPT_FAST), the initialization code (OPT_SLOW) and the Verilator runtime
# (OPT_GLOBAL). Measured against the default (-Os, none, -Os) in doc/flow.rst.
MAKE_OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
# A build whose generated C++ is smaller than this (bytes) is compiled as one unit: make
# VM_PARALLEL_BUILDS=0, with which Verilator's makefile includes every generated file in one
# V<top>__ALL.cpp compiled with OPT_FAST, without precompiled headers. The unit-test benches
# then build in about half the CPU time (doc/flow.rst).
SERIAL_BELOW = 30_000_000
RUN_FLAGS = ["+verilator+rand+reset+2"]
# Coverage (--coverage; make coverage, doc/flow.rst): every build is instrumented for line and
# branch coverage and for the covergroups; the configuration file turns line and branch coverage
# off for the testbench (dv/), so only the RTL is measured. Each seed writes COVERAGE_FILE in its
# own folder (an earlier seed's file there is removed first); scripts/coverage_report.py merges
# them.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/dnb_coverage.vlt"]
COVERAGE_FILE = "coverage.dat"
CFG_KEYS = {"TOP", "FILES", "SEEDS", "CI_SEEDS", "TIMEOUT", "ARGS", "VFLAGS"}
CFG_REQUIRED = ("TOP", "FILES", "SEEDS", "TIMEOUT")
# Seed tiers (--seeds, make test SEEDS=...): "ci" runs each test's CI_SEEDS, or the first of its
# SEEDS where it has no CI_SEEDS line (the tier of the CI command); "all" runs every seed of SEEDS
# (doc/flow.rst, "Seed tiers").
TIERS = ("ci", "all")
FAIL_MARKERS = ("TEST FAILED", "%Error", "%Fatal")
# Lines a test prints with a measured figure (throughput, latency); the runner repeats them under
# the seed's result line so that make test shows every figure.
FIGURE_PREFIXES = ("THROUGHPUT", "LATENCY")
TAIL_LINES = 20
LOG_LIMIT = 50 * 1024 * 1024
BUILD_TIMEOUT = 1800  # seconds, for each of the two build steps (--build-timeout)
# Measured times that order the work (doc/flow.rst, "Scheduling"): the table of a full run,
# committed, and the BUILD/test_times.txt of the last run in the build folder, which overrides it.
# A test in neither is expected to take DEFAULT_SEED_SHARE of its TIMEOUT per seed, a build
# DEFAULT_BUILD_SECONDS.
REFERENCE_TIMES = "scripts/test_times.txt"
DEFAULT_SEED_SHARE = 0.1
DEFAULT_BUILD_SECONDS = 60.0
# What a build is made from; their digest is written beside every seed that passes
# (BUILD/tests/<group>/<name>/seed<N>.pass), so that make mutants, which must see each mutant's
# seed pass unmutated, takes that result for a tree with the same digest instead of running the
# seed again (doc/flow.rst, "Mutants").
TREE_FOLDERS = ("rtl", "dv", "sw")
PASS_SUFFIX = ".pass"

print_lock = threading.Lock()


def say(text=""):
    with print_lock:
        print(text, flush=True)


def short(test):
    """Test folder below dv/tests, used for the build folder."""
    return test.removeprefix("dv/tests/")


def shown(path):
    """A log path as printed: relative to the working folder where it is below it."""
    rel = os.path.relpath(path)
    return path if rel.startswith("..") else rel


def tree_digest(root):
    """Digest of every file of TREE_FOLDERS below root (names and contents)."""
    digest = hashlib.sha1()
    for folder in TREE_FOLDERS:
        for path in sorted((root / folder).glob("**/*")):
            if path.is_file() and "__pycache__" not in path.parts:
                digest.update(path.relative_to(root).as_posix().encode() + b"\0")
                digest.update(path.read_bytes())
    return digest.hexdigest()


def parse_cfg(path):
    """Return (cfg dict, error string or None)."""
    cfg = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        key, sep, value = line.partition("=")
        key = key.strip()
        if not sep or key not in CFG_KEYS:
            return cfg, f"{path}:{number}: expected KEY=VALUE with KEY one of {sorted(CFG_KEYS)}"
        cfg[key] = value.strip()
    missing = [key for key in CFG_REQUIRED if not cfg.get(key)]
    if missing:
        return cfg, f"{path}: missing {', '.join(missing)}"
    try:
        cfg["SEEDS"] = [int(seed) for seed in cfg["SEEDS"].split()]
        cfg["CI_SEEDS"] = ([int(seed) for seed in cfg["CI_SEEDS"].split()]
                           if cfg.get("CI_SEEDS") else cfg["SEEDS"][:1])
        cfg["TIMEOUT"] = float(cfg["TIMEOUT"])
    except ValueError:
        return cfg, f"{path}: SEEDS and CI_SEEDS must be integers and TIMEOUT a number of seconds"
    # the CI tier is a part of the full one, so that make test SEEDS=all runs every seed CI runs
    extra = [seed for seed in cfg["CI_SEEDS"] if seed not in cfg["SEEDS"]]
    if extra or not cfg["CI_SEEDS"]:
        return cfg, f"{path}: CI_SEEDS must be one or more of SEEDS (not {extra})"
    return cfg, None


def tier_seeds(cfg, tier):
    """The seeds of a parsed test.cfg that the tier runs."""
    return cfg["CI_SEEDS"] if tier == "ci" else cfg["SEEDS"]


def parse_known_failing(path):
    """Return ({test path: reason}, [errors])."""
    known, errors = {}, []
    if not path.exists():
        return known, errors
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition("#")
        name = name.strip().rstrip("/")
        if not name.startswith("dv/tests/"):
            name = "dv/tests/" + name
        if not reason.strip():
            errors.append(f"{path}:{number}: '{name}' has no '# reason'")
        known[name] = reason.strip()
    return known, errors


class Output:
    """What a run printed: pass and fail markers, the last lines; the log is capped in size."""

    def __init__(self):
        self.passed = False
        self.marker = None
        self.tail = collections.deque(maxlen=TAIL_LINES)
        self.figures = []

    def scan(self, stream, log, mode):
        written = 0
        with open(log, mode) as out:
            for raw in stream:
                line = raw.decode(errors="replace").rstrip("\n")
                self.tail.append(line)
                self.passed = self.passed or line.startswith("TEST PASSED")
                if line.startswith(FIGURE_PREFIXES):
                    self.figures.append(line)
                self.marker = self.marker or next((m for m in FAIL_MARKERS if m in line), None)
                if written < LOG_LIMIT:
                    out.write(raw)
                    written += len(raw)
                    if written >= LOG_LIMIT:
                        out.write(b"\n[log cut here: over %d bytes]\n" % LOG_LIMIT)


class Usage:
    """Wall time, CPU time (user+sys, the process and its descendants) and the peak resident
    memory of the largest single process of one command."""

    def __init__(self, wall=0.0, cpu=0.0, peak_mb=0.0):
        self.wall, self.cpu, self.peak_mb = wall, cpu, peak_mb

    def __add__(self, other):
        return Usage(self.wall + other.wall, self.cpu + other.cpu,
                     max(self.peak_mb, other.peak_mb))


def run_logged(cmd, log, cwd, timeout, env=None, pass_fds=(), append=False):
    """Run cmd with output to log; return (exit code or None on time-out, Output, Usage)."""
    output = Output()
    start = time.time()
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            stdin=subprocess.DEVNULL, start_new_session=True, env=env,
                            pass_fds=pass_fds)
    reader = threading.Thread(target=output.scan, args=(proc.stdout, log, "ab" if append else "wb"))
    reader.start()
    expired = threading.Event()

    def kill():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, kill)
    timer.start()
    _, status, rusage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    reader.join()
    usage = Usage(time.time() - start, rusage.ru_utime + rusage.ru_stime, rusage.ru_maxrss / 1024)
    return (None if expired.is_set() else proc.returncode), output, usage


class Slots:
    """The job slots of the run: a pipe that holds one byte per free slot. Every step the runner
    starts (a verilation, a C++ compile, a simulation) holds one slot; the make of a C++ compile
    gets the pipe as a GNU make jobserver and takes further slots for its parallel compiles, so
    that no more than --jobs processes run at once in all."""

    def __init__(self, count):
        self.read_fd, self.write_fd = os.pipe()
        os.write(self.write_fd, b"+" * count)

    def acquire(self):
        # make may set the pipe non-blocking (the flag is shared with every process that holds
        # the pipe), so wait for a byte with select.
        while True:
            try:
                token = os.read(self.read_fd, 1)
                if token:
                    return token
            except BlockingIOError:
                pass
            select.select([self.read_fd], [], [])

    def release(self, token):
        os.write(self.write_fd, token)

    def free(self):
        """Slots free at this moment (bytes in the pipe)."""
        count = bytearray(4)
        fcntl.ioctl(self.read_fd, termios.FIONREAD, count)
        return int.from_bytes(count, sys.byteorder)

    def make_env(self):
        env = dict(os.environ)
        env["MAKEFLAGS"] = f" -j --jobserver-auth={self.read_fd},{self.write_fd}"
        env.pop("MAKELEVEL", None)
        env.pop("MFLAGS", None)
        return env


def compile_units(classes_mk):
    """The generated C++ files that make compiles (one object each), from the class lists of
    Verilator's V<top>_classes.mk: (model files, Verilator runtime files)."""
    model, runtime, listing = [], [], None
    try:
        lines = classes_mk.read_text().splitlines()
    except OSError:
        return model, runtime
    for line in lines:
        if line.startswith("VM_"):
            name = line.split()[0]
            listing = (model if name in ("VM_CLASSES_FAST", "VM_CLASSES_SLOW", "VM_SUPPORT_FAST",
                                         "VM_SUPPORT_SLOW")
                       else runtime if name in ("VM_GLOBAL_FAST", "VM_GLOBAL_SLOW") else None)
        elif not line.strip() or line.startswith("#"):
            listing = None
        elif listing is not None and line.strip() != "\\":
            listing.append(line.strip().rstrip("\\").strip())
    return model, runtime


class Build:
    """One Verilator build and the tests that share it."""

    def __init__(self, key, cfg):
        self.key = key
        self.cfg = cfg
        self.tests = []  # (test, cfg)
        self.binary = None
        self.usage = Usage()
        self.sim_wall = collections.Counter()  # test -> wall seconds of its seeds
        self.expect_build = DEFAULT_BUILD_SECONDS
        self.expect_seed = {}  # test -> expected wall seconds of one seed
        self.verilate_wall = 0.0

    @property
    def first(self):
        return self.tests[0][0]

    def estimate(self, times):
        """Take the expected build and seed times from times = (seed times, build times)."""
        seed_times, build_times = times
        # a build is named after its first test, which depends on the tests selected
        self.expect_build = next((build_times[test] for test, _ in self.tests
                                  if test in build_times), DEFAULT_BUILD_SECONDS)
        for test, cfg in self.tests:
            self.expect_seed[test] = seed_times.get(test, DEFAULT_SEED_SHARE * cfg["TIMEOUT"])

    def chain(self):
        """Expected wall time from the start of the build to the end of its longest seed."""
        return self.expect_build + max(self.expect_seed.values(), default=0.0)


def read_times(paths):
    """Expected times from test_times.txt tables: ({test: seconds per seed}, {first test of a
    build: seconds of the build}); a later table overrides an earlier one."""
    seed_times, build_times = {}, {}
    for path in paths:
        try:
            lines = path.read_text().splitlines()
        except OSError:
            continue
        for line in lines:
            parts = line.split()
            try:
                if len(parts) >= 4 and parts[1] == "s" and parts[2] == "build":
                    build_times[parts[3]] = float(parts[0])
                elif len(parts) >= 5 and parts[1] == "s" and parts[3].startswith("seed"):
                    seed_times[parts[4]] = float(parts[0]) / max(1, int(parts[2]))
            except ValueError:
                continue
    return seed_times, build_times


class Runner:
    def __init__(self, root, build, known, jobs, build_only=False, coverage=False,
                 build_timeout=BUILD_TIMEOUT):
        self.root = root
        self.build_timeout = build_timeout
        self.build_only = build_only
        self.coverage = coverage
        self.build = build
        self.known = known
        self.jobs = jobs
        self.slots = Slots(jobs)
        self.results = []  # (test, seed, status)
        self.lock = threading.Lock()
        self.changed = threading.Condition(self.lock)  # a task was submitted or has ended
        self.ready = []  # heap of (-expected chain, order, name, function, args)
        self.order = itertools.count()
        self.pending = 0  # tasks submitted and not ended
        self.running = 0  # tasks started and not ended
        self.build_usage = Usage()
        self.sim_usage = Usage()
        # object folder of each C++ compile running -> (its compile units, the build's chain,
        # whether it builds precompiled headers)
        self.compiling = {}
        self.demand = (0.0, 0)  # (time, C++ units left) of the last look at those folders
        self.timeline = []  # (start, end, name) of every task, for BUILD/schedule.txt
        self.start_time = time.time()
        self.digest = tree_digest(root)

    # ---- scheduling: the task expected to lead the longest chain first ---------------------------
    def submit(self, chain, name, function, *args):
        """Queue a task; chain is the expected wall time from its start to the end of the last
        task that depends on it (a seed: its own time)."""
        with self.lock:
            self.pending += 1
            heapq.heappush(self.ready, (-chain, next(self.order), name, function, args))
            self.changed.notify_all()

    def units_left(self):
        """Compile units of the running compiles that have no object file yet (at most once a
        second from the folders), and 2 for a compile whose two precompiled headers are not
        written yet."""
        with self.lock:
            when, left = self.demand
            folders = {folder: (units, pch) for folder, (units, _, pch) in self.compiling.items()}
        if time.time() - when < 1.0:
            return left
        left = 0
        for folder, (units, pch) in folders.items():
            names = set(os.listdir(folder))
            if pch and sum(name.endswith(".gch") for name in names) < 2:
                left += 2
            else:
                left += sum(1 for unit in units if unit + ".o" not in names)
        with self.lock:
            self.demand = (time.time(), left)
        return left

    def pick(self):
        """Take the first ready task that may start in the slot the caller holds, or None.
        A task yields to the running compiles of builds whose chain is longer while their
        compile units waiting for a slot are at least as many as the free slots (make takes them
        through the jobserver): the large builds are not starved by the seeds and builds of
        lesser ones, and no slot stays empty while work waits."""
        left = self.units_left()
        with self.lock:
            free = self.slots.free() + 1  # with the slot the caller holds
            # compiler processes running: each compile's first job runs in the compile task's
            # own slot, further ones in the slots make took beyond those of the tasks
            in_flight = max(0, self.jobs - free - self.running) + len(self.compiling)
            waiting = max(0, left - in_flight)
            longest = max((chain for _, chain, _ in self.compiling.values()), default=None)
            for entry in sorted(self.ready):
                if longest is not None and longest > -entry[0] and waiting >= free:
                    continue
                self.ready.remove(entry)
                heapq.heapify(self.ready)
                self.running += 1
                return entry
        return None

    def restore_slots(self):
        """Put back the slots that a make killed at its time-out took with it (its compiles
        held them and could not return them). While no compile runs, every slot not held by a
        task is free; the caller holds one."""
        with self.lock:
            if self.compiling:
                return
            missing = self.jobs - self.running - 1 - self.slots.free()
        if missing > 0:
            self.slots.release(b"+" * missing)

    def start(self, token, entry):
        _, _, name, function, args = entry

        def body():
            began = time.time()
            try:
                function(*args)
            except Exception as err:  # a runner fault fails the tests concerned, never the run
                say(f"ERROR runner: {err!r}")
            finally:
                self.slots.release(token)
                with self.lock:
                    self.timeline.append((began - self.start_time, time.time() - self.start_time,
                                          name))
                    self.running -= 1
                    self.pending -= 1
                    self.changed.notify_all()

        threading.Thread(target=body, daemon=True).start()

    def run_all(self, builds):
        """Every task holds one slot; a free slot goes to the ready task with the longest
        expected chain that may start (pick)."""
        for build in builds:
            self.submit(build.chain() + 1.0, f"verilate {build.first}", self.verilate, build)
        while True:
            with self.lock:
                while self.pending and not self.ready:
                    self.changed.wait()
                if not self.pending:
                    break
            token = self.slots.acquire()
            self.restore_slots()
            entry = self.pick()
            if entry is None:
                # nothing may start: leave the slot to make and look again when a task is
                # submitted or ends, or in half a second
                self.slots.release(token)
                with self.lock:
                    self.changed.wait(0.5)
                continue
            self.start(token, entry)

    # ---- results ---------------------------------------------------------------------------------
    def record(self, test, seed, ok, detail, log, lines=(), usage=None, figures=(),
               never_known=False):
        """never_known: a failure that known_failing.txt cannot excuse (a build error, a bad
        test.cfg, a runner fault): FAIL even for a listed test."""
        reason = self.known.get(test)
        if ok:
            status = "PASS"
            note = "" if reason is None else " (listed in known_failing.txt, now passes: remove it)"
        elif reason is not None and not never_known:
            status, note = "KNOWN-FAIL", f" ({detail}; known: {reason})"
        elif reason is not None:
            status, note = "FAIL", f" ({detail}; listed in known_failing.txt, but a build error " \
                                   "is never a known failure)"
        else:
            status, note = "FAIL", f" ({detail})"
        took = "" if usage is None else f" time={usage.wall:.1f}s"
        text = [f"{status} {test} seed={seed}{took}{note} log: {shown(log)}"]
        text += ["    " + line for line in figures]
        if not ok:
            text += ["    | " + line for line in lines]
        say("\n".join(text))
        with self.lock:
            self.results.append((test, seed, status))

    def fail_build(self, build, detail, log, lines):
        for test, cfg in build.tests:
            for index, seed in enumerate(cfg["SEEDS"]):
                self.record(test, seed, False, detail, log, lines if index == 0 else (),
                            never_known=True)

    # ---- steps -----------------------------------------------------------------------------------
    def work(self, build):
        return self.build / "tests" / short(build.first)

    def verilate(self, build):
        cfg = build.cfg
        work = self.work(build)
        work.mkdir(parents=True, exist_ok=True)
        log = work / "build.log"
        groups = ["--output-groups", str(max(2, GROUPS_PER_JOB * self.jobs))]
        cmd = ["verilator", *VERILATOR_FLAGS, *SPLIT_FLAGS, *groups, "--top-module", cfg["TOP"],
               "-Mdir", str(work / "obj"), "-o", "sim",
               *(COVERAGE_FLAGS if self.coverage else []), *cfg.get("VFLAGS", "").split()]
        for item in cfg["FILES"].split():
            cmd += ["-f", item] if item.endswith(".f") else [item]
        try:
            rc, output, usage = run_logged(cmd, log, self.root, self.build_timeout)
        except OSError as err:  # e.g. verilator missing: the tests fail, the run goes on
            self.fail_build(build, f"build error: {err!r}", log, ())
            return
        build.usage = usage
        if rc != 0:
            detail = "verilation timed out" if rc is None else f"verilation failed, exit code {rc}"
            self.fail_build(build, detail, log, output.tail)
            return
        build.verilate_wall = usage.wall
        self.submit(build.chain(), f"compile {build.first}", self.compile, build)

    def compile(self, build):
        work = self.work(build)
        log = work / "build.log"
        prefix = "V" + build.cfg["TOP"]
        cmd = ["make", "-C", str(work / "obj"), "-f", f"{prefix}.mk", *MAKE_OPT]
        env = self.slots.make_env()
        # The Verilator runtime (verilated.cpp and the like) is the same C++ with the same flags in
        # every build: ccache, where it is installed, compiles it once per build folder.
        if shutil.which("ccache"):
            cmd.append("OBJCACHE=ccache")
            env["CCACHE_DIR"] = str(self.build / "ccache")
        model, runtime = compile_units(work / "obj" / f"{prefix}_classes.mk")
        # the files that --output-groups concatenates are included by the group files
        size = sum(path.stat().st_size for path in (work / "obj").glob(f"{prefix}*.cpp")
                   if path.name != f"{prefix}__ALL.cpp")
        serial = size < SERIAL_BELOW
        if serial:
            cmd.append("VM_PARALLEL_BUILDS=0")
            model = [f"{prefix}__ALL"]
        with self.lock:
            self.compiling[work / "obj"] = (model + runtime, build.chain(), not serial)
        try:
            rc, output, usage = run_logged(cmd, log, self.root, self.build_timeout, env=env,
                                           pass_fds=(self.slots.read_fd, self.slots.write_fd),
                                           append=True)
        except OSError as err:
            self.fail_build(build, f"build error: {err!r}", log, ())
            return
        finally:
            with self.lock:
                self.compiling.pop(work / "obj", None)
        total = build.usage + usage
        build.usage = total
        with self.lock:
            self.build_usage = self.build_usage + total
        if rc != 0:
            detail = ("C++ compile timed out" if rc is None
                      else f"C++ compile failed, exit code {rc}")
            self.fail_build(build, detail, log, output.tail)
            return
        say(f"BUILT {build.first} in {total.wall:.0f} s (verilation {build.verilate_wall:.0f} s, "
            f"C++ {usage.wall:.0f} s; cpu {total.cpu:.0f} s; largest process "
            f"{total.peak_mb:.0f} MB)")
        for test, _ in build.tests[1:]:
            say(f"BUILT {test}: shares the build of {build.first}")
        build.binary = work / "obj" / "sim"
        if self.build_only:
            return
        # Every seed of every build competes for the slots: the longest expected first.
        for test, cfg in build.tests:
            for seed in cfg["SEEDS"]:
                self.submit(build.expect_seed[test], f"seed {test} {seed}", self.run_seed, build,
                            test, cfg, seed)

    def run_seed(self, build, test, cfg, seed):
        try:
            self.run_seed_checked(build, test, cfg, seed)
        except Exception as err:  # a runner fault fails the seed, never the whole report
            self.record(test, seed, False, f"runner error: {err!r}", build.binary,
                        never_known=True)

    def run_seed_checked(self, build, test, cfg, seed):
        work = self.build / "tests" / short(test) / f"seed{seed}"
        work.mkdir(parents=True, exist_ok=True)
        log = work.with_suffix(".log")
        passed = work.with_suffix(PASS_SUFFIX)
        # a coverage file or pass record left by an earlier run of this seed never stands for
        # this run
        (work / COVERAGE_FILE).unlink(missing_ok=True)
        passed.unlink(missing_ok=True)
        plusargs = cfg.get("ARGS", "").replace("{root}", str(self.root)).split()
        cmd = [str(build.binary), *RUN_FLAGS, f"+verilator+seed+{seed}", *plusargs]
        if self.coverage:
            cmd.append(f"+verilator+coverage+file+{COVERAGE_FILE}")
        rc, output, usage = run_logged(cmd, log, work, cfg["TIMEOUT"])
        with self.lock:
            self.sim_usage = self.sim_usage + usage
            build.sim_wall[test] += usage.wall
        if rc is None:
            detail = f"timed out after {cfg['TIMEOUT']:g} s"
        elif rc != 0:
            detail = f"exit code {rc}"
        elif output.marker:
            detail = f"log contains '{output.marker}'"
        elif not output.passed:
            detail = "no line starting 'TEST PASSED'"
        else:
            detail = None
            passed.write_text(self.digest + "\n")
        self.record(test, seed, detail is None, detail, log, output.tail, usage, output.figures)


def select_tests(tests, patterns):
    """Tests whose folder path contains a pattern, or matches it as a glob (the whole path, the
    path below dv/tests or the folder name)."""
    if not patterns:
        return tests
    def matches(test, pattern):
        if not any(ch in pattern for ch in "*?["):
            return pattern in test
        names = (test, short(test), test.rsplit("/", 1)[-1])
        return any(fnmatch.fnmatch(name, pattern) for name in names)
    return {test: item for test, item in tests.items()
            if any(matches(test, pattern) for pattern in patterns)}


def main():
    here = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("filters", nargs="*",
                        help="run tests whose folder path contains this text or matches this glob")
    parser.add_argument("--root", type=Path, default=here,
                        help="repository root (default: %(default)s)")
    parser.add_argument("--build", type=Path, help="build folder (default: ROOT/build)")
    # The cores this process may run on (taskset and cgroup CPU sets narrow them).
    cores = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count()
    parser.add_argument("-j", "--jobs", type=int, default=cores or 1,
                        help="processes at a time: verilations, C++ compiles, simulations "
                             "(default: %(default)s)")
    parser.add_argument("--seeds", choices=TIERS, default="ci",
                        help="seed tier: ci (each test's CI_SEEDS, else its first seed) or all "
                             "(every seed of SEEDS; default: %(default)s)")
    parser.add_argument("--list", action="store_true", help="list the selected tests and exit")
    parser.add_argument("--build-only", action="store_true",
                        help="build the selected tests, run no seed")
    parser.add_argument("--coverage", action="store_true",
                        help="instrument the builds for line, branch and user coverage; each seed "
                             f"writes {COVERAGE_FILE} in its folder")
    parser.add_argument("--build-timeout", type=float, default=BUILD_TIMEOUT,
                        help="seconds allowed for each of a build's two steps (default: "
                             "%(default)g)")
    args = parser.parse_args()
    root = args.root.resolve()
    build = (args.build or root / "build").resolve()
    jobs = max(1, args.jobs)
    start = time.time()

    all_tests = {str(path.parent.relative_to(root)): parse_cfg(path)
                 for path in sorted((root / "dv" / "tests").glob("**/test.cfg"))}
    tests = select_tests(all_tests, args.filters)
    # From here on a test's SEEDS are the seeds of the selected tier.
    skipped = 0
    for cfg, error in tests.values():
        if not error:
            skipped += len(cfg["SEEDS"]) - len(tier_seeds(cfg, args.seeds))
            cfg["SEEDS"] = tier_seeds(cfg, args.seeds)
    known, errors = parse_known_failing(root / "dv" / "tests" / "known_failing.txt")
    errors += [f"known_failing.txt lists '{name}', which is not a test folder"
               for name in known if name not in all_tests]

    if args.list:
        for test, (cfg, error) in tests.items():
            mark = " [known failing]" if test in known else ""
            seeds = cfg.get("SEEDS")
            seeds = " ".join(map(str, seeds)) if isinstance(seeds, list) else seeds
            say(f"{test}: TOP={cfg.get('TOP')} SEEDS={seeds}{mark}"
                + (f" ERROR: {error}" if error else ""))
        say(f"{len(tests)} tests, {sum(len(c.get('SEEDS', [])) for c, e in tests.values() if not e)} "
            f"seeds of tier {args.seeds}")
        return 0 if tests else 1

    for error in errors:
        say(f"ERROR {error}")
    say(f"seeds: tier {args.seeds}"
        + (f", {skipped} seeds of the full tier not run (make test SEEDS=all runs them)"
           if skipped else ""))
    runner = Runner(root, build, known, jobs, args.build_only, args.coverage, args.build_timeout)
    builds = {}
    for test, (cfg, error) in tests.items():
        if error:
            log = build / "tests" / short(test) / "config.log"
            log.parent.mkdir(parents=True, exist_ok=True)
            log.write_text(error + "\n")
            for seed in cfg.get("SEEDS") if isinstance(cfg.get("SEEDS"), list) else ["?"]:
                runner.record(test, seed, False, "bad test.cfg", log, [error],
                              never_known=True)
            continue
        key = (cfg["TOP"], cfg["FILES"], cfg.get("VFLAGS", ""))
        builds.setdefault(key, Build(key, cfg)).tests.append((test, cfg))
    # Expected times: a build's verilation comes first when its build and its longest seed are
    # expected to take the longest (doc/flow.rst, "Scheduling").
    times = read_times([root / REFERENCE_TIMES, build / "test_times.txt"])
    for item in builds.values():
        item.estimate(times)
    ordered = sorted(builds.values(), key=lambda b: (-b.chain(), b.first))
    runner.run_all(ordered)
    # A seed without a result (a fault of the runner) fails; with --build-only, a build without
    # its executable does.
    seen = {(test, seed) for test, seed, _ in runner.results}
    for item in ordered:
        for test, cfg in item.tests:
            for seed in cfg["SEEDS"]:
                if (test, seed) in seen:
                    continue
                if not args.build_only:
                    runner.record(test, seed, False, "no result (runner fault)", build,
                                  never_known=True)
                elif item.binary is None:
                    runner.record(test, seed, False, "not built (runner fault)", build,
                                  never_known=True)

    statuses = [status for _, _, status in runner.results]
    passed = statuses.count("PASS")
    failed = statuses.count("FAIL") + len(errors)
    known_fail = statuses.count("KNOWN-FAIL")
    failures = sorted(f"{test} seed={seed}" for test, seed, status in runner.results
                      if status == "FAIL")
    # Simulation time per build and per test (wall seconds, summed over the seeds), the slowest
    # first; the table per test and the wall time of each build go to BUILD/test_times.txt, the
    # start and end of every task to BUILD/schedule.txt.
    table = []
    for item in ordered:
        total = sum(item.sim_wall.values())
        seeds = sum(len(cfg["SEEDS"]) for _, cfg in item.tests)
        say(f"SIMTIME build of {item.first}: {len(item.tests)} tests, {seeds} seeds, "
            f"{total:.0f} s")
        if item.binary is not None:
            cxx, cpu = item.usage.wall - item.verilate_wall, item.usage.cpu
            table.append(f"{item.usage.wall:8.1f} s  build  {item.first}  (verilation "
                         f"{item.verilate_wall:.0f} s, C++ {cxx:.0f} s; cpu {cpu:.0f} s)")
        for test, cfg in sorted(item.tests, key=lambda t: -item.sim_wall[t[0]]):
            if item.sim_wall[test] > 0:
                table.append(f"{item.sim_wall[test]:8.1f} s  {len(cfg['SEEDS'])} seeds  {test}  "
                             f"(build of {item.first})")
    if table:
        build.mkdir(parents=True, exist_ok=True)
        (build / "test_times.txt").write_text("\n".join(table) + "\n")
    if runner.timeline:
        build.mkdir(parents=True, exist_ok=True)
        (build / "schedule.txt").write_text("".join(
            f"{began:8.1f} {ended:8.1f}  {name}\n"
            for began, ended, name in sorted(runner.timeline)))
    if not tests:
        say(f"ERROR no test found under {root / 'dv' / 'tests'}"
            + (f" matching {args.filters}" if args.filters else ""))
    for item in failures + errors:
        say(f"FAILED {item}")
    own = resource.getrusage(resource.RUSAGE_SELF)
    say(f"test: wall {time.time() - start:.0f} s, cpu {runner.build_usage.cpu:.0f} s in "
        f"{len(builds)} builds and {runner.sim_usage.cpu:.0f} s in simulations "
        f"(runner {own.ru_utime + own.ru_stime:.0f} s), {jobs} jobs at a time")
    say(f"{known_fail} known-fail")
    say(f"{passed} passed, {failed} failed")
    if args.build_only:
        say(f"{len(builds)} builds, {failed} failed seeds")
        return 1 if failed or not builds else 0
    return 1 if failed or not statuses else 0


if __name__ == "__main__":
    sys.exit(main())
