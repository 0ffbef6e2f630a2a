#!/usr/bin/env python3
"""Run the planted one-line RTL faults of dv/mutants/mutants.tsv against their tests (make mutants).

Each mutant is applied to a copy of rtl/, dv/ and sw/ under BUILD/mutants/<id>/ (hard links, the
mutated file written anew), never to the tree itself. Its line is found by its anchor (the old
text, with the text of the next line where the row gives a context) within WINDOW lines of the
recorded line; an anchor found there more than once is an error. The test's bench is built with
the options of scripts/run_tests.py and one seed is run. A mutant is killed when the seed fails
(exit code, "TEST FAILED", "%Error" or "%Fatal", or no "TEST PASSED"; the testbench's cycle
watchdog is such a failure). A build error, a wall-clock time-out or an anchor not found, or
found more than once, is an error, never a kill. Two-die benches are built once unmutated
(BUILD/mutants/base/), each mutant's seed is first run there (an unmutated failure is an error)
unless make test passed it on a tree of the same digest (its BUILD/tests/<test>/seed<N>.pass
record), and each mutant recompiles only the generated files that differ. The run fails on any
survivor not waived, any error or more than two waivers. See doc/flow.rst, "Mutants".
  scripts/mutants.py [--build B] [--jobs N] [ids...]
  scripts/mutants.py --locate      (only find every row's anchor)
  scripts/mutants.py --candidates CONTROL ASSIGNMENT  (the candidate lines of the draw)
"""

import argparse
import hashlib
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402  (the runner's build options and test.cfg parser)

WINDOW = 60  # lines around the recorded line searched for the old text
MAX_WAIVED = 2
TREE_FOLDERS = run_tests.TREE_FOLDERS  # what a bench is built from
# context: empty, or the text of the line right after the old text; the row's anchor is then the
# two lines, for an old text that is not unique within WINDOW lines of the recorded line.
COLUMNS = ["id", "class", "file", "line", "old", "new", "context", "test", "seed", "verdict"]


# ---- candidate lines ---------------------------------------------------------------------------
def candidates(root, control_out, assignment_out):
    """Write the candidate RTL statement lines, path:line:text, in two classes."""
    lhs = r"[A-Za-z_][\w.]*(\[[^\]]*\])*(\.\w+)*(\[[^\]]*\])*"
    assign_re = re.compile(r"^(assign\s+)?" + lhs + r"\s*(<=|=)\s*(?P<rhs>[^=].*);$")
    cond_re = re.compile(r"^(end\s+)?(if|else\s+if)\s*\(.*\)\s*(begin)?$")
    boolop = re.compile(r"&&|\|\||==|!=|<|>|!\s*[\w(]|\?")
    const = re.compile(r"^\s*(\d*'[bdhBDH]?[0-9a-fA-FxX_]+|'[01]|[0-9]+|'\{.*\}"
                       r"|[A-Z][A-Z0-9_]*)\s*$")
    control, assignment = [], []
    files = sorted(p for p in (root / "rtl").glob("**/*.sv")
                   if not p.relative_to(root).as_posix().startswith("rtl/pkg/")
                   and "/tech/" not in p.as_posix())
    for path in files:
        rel = path.relative_to(root).as_posix()
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0].strip()
            if not code or ": g_" in code or code.startswith("$"):
                continue
            match = assign_re.match(code)
            if cond_re.match(code):
                control.append(f"{rel}:{number}:{code}")
            elif match and not const.match(match.group("rhs")):
                target = control if boolop.search(match.group("rhs")) else assignment
                target.append(f"{rel}:{number}:{code}")
    Path(control_out).write_text("".join(line + "\n" for line in control))
    Path(assignment_out).write_text("".join(line + "\n" for line in assignment))
    print(f"{len(control)} control and {len(assignment)} assignment lines in {len(files)} files")


# ---- table -------------------------------------------------------------------------------------
def read_table(path):
    rows, errors = [], []
    header = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if header is None:
            header = fields
            if header != COLUMNS:
                errors.append(f"{path}:{number}: header is not {' '.join(COLUMNS)}")
                return rows, errors
            continue
        if len(fields) != len(COLUMNS):
            errors.append(f"{path}:{number}: {len(fields)} columns, expected {len(COLUMNS)}")
            continue
        row = dict(zip(COLUMNS, fields))
        try:
            row["line"] = int(row["line"])
            row["seed"] = int(row["seed"])
        except ValueError:
            errors.append(f"{path}:{number}: line and seed must be numbers")
            continue
        if row["verdict"] != "kill" and not row["verdict"].startswith("waived: "):
            errors.append(f"{path}:{number}: verdict must be 'kill' or 'waived: <reason>'")
            continue
        if row["old"].strip() == row["new"].strip():
            errors.append(f"{path}:{number}: new text equals old text")
            continue
        rows.append(row)
    if header is None:
        errors.append(f"{path}: no header line")
    return rows, errors


def locate(root, row):
    """Return (line index, detail) of the row's anchor within WINDOW lines of the recorded line,
    or (None, reason) when it is not there or is there more than once: the old text (the whole
    line, without leading and trailing blanks) and, where the row gives a context, the text of
    the next line. An anchor found twice may not sit on the drawn line, so it is refused."""
    path = root / row["file"]
    if not path.exists():
        return None, f"{row['file']} does not exist"
    lines = path.read_text().splitlines()
    want = row["old"].strip()
    after = row["context"].strip()
    recorded = row["line"] - 1
    hits = [i for i in range(max(0, recorded - WINDOW), min(len(lines), recorded + WINDOW + 1))
            if lines[i].strip() == want
            and (not after or (i + 1 < len(lines) and lines[i + 1].strip() == after))]
    anchor = "old text" + (" and context" if after else "")
    if not hits:
        return None, f"{anchor} not found within {WINDOW} lines of {row['file']}:{row['line']}"
    if len(hits) > 1:
        return None, (f"{anchor} found {len(hits)} times within {WINDOW} lines of "
                      f"{row['file']}:{row['line']} (lines {', '.join(str(i + 1) for i in hits)});"
                      " the anchor must be unique (give or change the row's context)")
    moved = "" if hits[0] == recorded else f" (found at line {hits[0] + 1})"
    return hits[0], moved


# ---- trees and builds --------------------------------------------------------------------------
def make_tree(root, tree, row=None, index=None):
    """Copy rtl/, dv/ and sw/ (the driver the testbench runs) by hard links; write the mutated
    file anew (never through a link)."""
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for folder in TREE_FOLDERS:
        subprocess.run(["cp", "-al", str(root / folder), str(tree / folder)], check=True)
    if row is not None:
        target = tree / row["file"]
        lines = (root / row["file"]).read_text().split("\n")
        old = lines[index]
        lines[index] = old.replace(row["old"].strip(), row["new"].strip(), 1)
        target.unlink()
        target.write_text("\n".join(lines))


def run_cmd(cmd, cwd, log, timeout, env=None):
    """Run a command into a log; return its exit code, or None on a time-out."""
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


# Two-die benches: the generated C++ in many small groups, so that a mutant recompiles only the
# few groups whose files it changes, and compiled without optimization: for a mutant the compile
# costs more than its one seed's simulation. Their seeds get TWO_DIE_TIMEOUT_FACTOR times the
# test's TIMEOUT (the code runs slower; a time-out is never a kill).
TWO_DIE_GROUPS = 48
TWO_DIE_MAKE_OPT = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
TWO_DIE_TIMEOUT_FACTOR = 3


def verilate_cmd(cfg, mdir, incremental):
    cmd = ["verilator", *run_tests.VERILATOR_FLAGS]
    if incremental:
        cmd += [*run_tests.SPLIT_FLAGS, "--output-groups", str(TWO_DIE_GROUPS)]
    cmd += ["--top-module", cfg["TOP"], "-Mdir", str(mdir), "-o", "sim",
            *cfg.get("VFLAGS", "").split()]
    for item in cfg["FILES"].split():
        cmd += ["-f", item] if item.endswith(".f") else [item]
    return cmd


def make_cmd(cfg, mdir, incremental, jobs, cache=True):
    """The C++ build of a bench; with cache (and ccache installed) through ccache, cache in
    BUILD/ccache as make test has it, so that the Verilator runtime, the same in every build, is
    compiled once (a mutant's recompile of a two-die bench, whose runtime objects are copied
    from its base, passes cache=False: its files always miss)."""
    opt = TWO_DIE_MAKE_OPT if incremental else run_tests.MAKE_OPT
    cmd = ["make", "-C", str(mdir), "-f", f"V{cfg['TOP']}.mk", *opt, f"-j{jobs}"]
    if not incremental:
        cmd.append("VM_PARALLEL_BUILDS=0")
    if cache and shutil.which("ccache"):
        cmd.append("OBJCACHE=ccache")
    return cmd


def make_env(build):
    """The environment of the C++ builds: ccache's cache in BUILD/ccache (scripts/run_tests.py)."""
    env = dict(os.environ)
    env["CCACHE_DIR"] = str(build / "ccache")
    return env


def is_two_die(cfg):
    return any(item.startswith("dv/tb/") for item in cfg["FILES"].split())


def bench_key(cfg):
    text = "\n".join((cfg["TOP"], cfg["FILES"], cfg.get("VFLAGS", "")))
    return hashlib.sha1(text.encode()).hexdigest()[:10]


def sync_changed(gen, obj):
    """Copy into obj the generated files of gen that differ; keep the others' times."""
    names_gen = {p.name for p in gen.iterdir() if p.is_file()}
    names_obj = {p.name for p in obj.iterdir() if p.is_file() and p.suffix in (".cpp", ".h")}
    changed = 0
    for name in sorted(names_gen):
        src, dst = gen / name, obj / name
        if dst.exists() and src.read_bytes() == dst.read_bytes():
            continue
        shutil.copy2(src, dst)
        os.utime(dst)
        changed += 1
    removed = names_obj - names_gen  # files Verilator no longer writes
    for name in removed:
        (obj / name).unlink()
        changed += 1
    if removed:
        # an object whose dependency list names a removed file is rebuilt
        for dep in obj.glob("*.d"):
            text = dep.read_text(errors="replace")
            if any(name in text for name in removed):
                dep.unlink()
                dep.with_suffix(".o").unlink(missing_ok=True)
    return changed


def say(text):
    print(text, flush=True)


# ---- one mutant --------------------------------------------------------------------------------
class Runner:
    def __init__(self, root, build, jobs, base_jobs):
        self.root = root
        self.build = build
        self.jobs = jobs
        self.base_jobs = base_jobs
        self.lock = threading.Lock()
        self.bases = {}
        self.baselines = {}
        self.digest = run_tests.tree_digest(root)

    def base(self, cfg, log):
        """Unmutated build of a two-die bench: BUILD/mutants/base/<key>/obj (built once)."""
        key = bench_key(cfg)
        with self.lock:
            event = self.bases.get(key)
            owner = event is None
            if owner:
                event = self.bases[key] = threading.Event()
                event.ok = False
        where = self.build / "mutants" / "base" / key
        stamp = where / "tree.sha1"
        if owner and stamp.exists() and stamp.read_text() == self.digest and (
                where / "obj" / "sim").exists():
            say(f"BASE     {key}  reused ({cfg['TOP']} {cfg['FILES']}, same tree)")
            event.ok = True
            event.set()
        elif owner:
            begin = time.monotonic()
            if stamp.exists():
                stamp.unlink()
            tree = where / "tree"
            make_tree(self.root, tree)
            obj = where / "obj"
            gen = where / "gen"
            if gen.exists():
                shutil.rmtree(gen)
            blog = where / "build.log"
            blog.write_text("")
            ok = run_cmd(verilate_cmd(cfg, gen, True), tree, blog, run_tests.BUILD_TIMEOUT) == 0
            if ok:
                # A build left by an earlier run (another tree) is updated, not rebuilt: only
                # the generated files that differ are replaced, so make recompiles only those.
                if obj.exists() and (obj / f"V{cfg['TOP']}.mk").exists():
                    sync_changed(gen, obj)
                    shutil.rmtree(gen)
                else:
                    if obj.exists():
                        shutil.rmtree(obj)
                    gen.rename(obj)
                ok = run_cmd(make_cmd(cfg, obj, True, self.base_jobs), tree, blog,
                             run_tests.BUILD_TIMEOUT, env=make_env(self.build)) == 0
            if ok:
                stamp.write_text(self.digest)
            say(f"BASE     {key}  {'built' if ok else 'FAILED'} in "
                f"{time.monotonic() - begin:.0f} s ({cfg['TOP']} {cfg['FILES']}), {blog}")
            event.ok = ok
            event.set()
        event.wait()
        return (where / "obj") if event.ok else None

    def baseline(self, base, cfg, row):
        """Run the mutant's seed on the unmutated two-die build (once per test and seed), unless
        make test passed it on a tree of the same digest (its pass record); return None if it
        passes, else the reason."""
        key = (row["test"], row["seed"])
        with self.lock:
            event = self.baselines.get(key)
            owner = event is None
            if owner:
                event = self.baselines[key] = threading.Event()
                event.reason = "not run"
        record = (self.build / "tests" / row["test"] / f"seed{row['seed']}").with_suffix(
            run_tests.PASS_SUFFIX)
        if owner and record.exists() and record.read_text().strip() == self.digest:
            # make test passed this seed on this same tree (make ci runs it before make
            # mutants): that is the unmutated run
            say(f"BASELINE {row['test']} seed {row['seed']}: PASS (make test on this tree, "
                f"{record.with_suffix('.log')})")
            event.reason = None
            event.set()
        elif owner:
            where = base.parent / "baseline" / f"{row['test'].replace('/', '_')}_seed{row['seed']}"
            where.mkdir(parents=True, exist_ok=True)
            log = where.with_suffix(".log")
            log.write_text("")
            tree = base.parent / "tree"
            plusargs = cfg.get("ARGS", "").replace("{root}", str(tree)).split()
            cmd = [str(base / "sim"), *run_tests.RUN_FLAGS, f"+verilator+seed+{row['seed']}",
                   *plusargs]
            rc = run_cmd(cmd, where, log, cfg["TIMEOUT"] * TWO_DIE_TIMEOUT_FACTOR)
            text = log.read_text(errors="replace")
            if rc == 0 and any(line.startswith("TEST PASSED") for line in text.splitlines()) and \
                    not any(marker in text for marker in run_tests.FAIL_MARKERS):
                event.reason = None
            else:
                event.reason = f"the unmutated test fails with this seed ({log})"
            say(f"BASELINE {row['test']} seed {row['seed']}: "
                f"{'PASS' if event.reason is None else 'FAIL'} ({log})")
            event.set()
        event.wait()
        return event.reason

    def one(self, row):
        """Return (status, detail, wall): status KILLED, SURVIVED or ERROR."""
        start = time.monotonic()
        work = self.build / "mutants" / row["id"]
        index, detail = locate(self.root, row)
        if index is None:
            return "ERROR", detail, time.monotonic() - start
        moved = detail
        cfg_path = self.root / "dv" / "tests" / row["test"] / "test.cfg"
        if not cfg_path.exists():
            return "ERROR", f"no test dv/tests/{row['test']}", time.monotonic() - start
        cfg, error = run_tests.parse_cfg(cfg_path)
        if error:
            return "ERROR", f"dv/tests/{row['test']}/test.cfg: {error}", time.monotonic() - start
        if row["seed"] not in cfg["CI_SEEDS"]:
            return ("ERROR", f"seed {row['seed']} is not among the test's CI_SEEDS (the CI runs "
                    "only those unmutated)", time.monotonic() - start)
        tree = work / "tree"
        make_tree(self.root, tree, row, index)
        log = work / "build.log"
        log.write_text("")
        two_die = is_two_die(cfg)
        obj = work / "obj"
        if obj.exists():
            shutil.rmtree(obj)
        if two_die:
            base = self.base(cfg, log)
            if base is None:
                return "ERROR", "the unmutated bench did not build", time.monotonic() - start
            reason = self.baseline(base, cfg, row)
            if reason:
                return "ERROR", reason, time.monotonic() - start
            gen = work / "gen"
            if gen.exists():
                shutil.rmtree(gen)
            rc = run_cmd(verilate_cmd(cfg, gen, True), tree, log, run_tests.BUILD_TIMEOUT)
            if rc != 0:
                return "ERROR", f"verilation failed ({rc}), {log}", time.monotonic() - start
            subprocess.run(["cp", "-a", str(base), str(obj)], check=True)
            changed = sync_changed(gen, obj)
            shutil.rmtree(gen)
            moved += f" ({changed} generated files differ)"
        else:
            rc = run_cmd(verilate_cmd(cfg, obj, False), tree, log, run_tests.BUILD_TIMEOUT)
            if rc != 0:
                return "ERROR", f"verilation failed ({rc}), {log}", time.monotonic() - start
        rc = run_cmd(make_cmd(cfg, obj, two_die, 1, cache=not two_die), tree, log,
                     run_tests.BUILD_TIMEOUT, env=make_env(self.build))
        if rc != 0:
            return "ERROR", f"C++ build failed ({rc}), {log}", time.monotonic() - start
        run_dir = work / f"seed{row['seed']}"
        run_dir.mkdir(exist_ok=True)
        seed_log = work / f"seed{row['seed']}.log"
        seed_log.write_text("")
        plusargs = cfg.get("ARGS", "").replace("{root}", str(tree)).split()
        cmd = [str(obj / "sim"), *run_tests.RUN_FLAGS, f"+verilator+seed+{row['seed']}",
               *plusargs]
        timeout = cfg["TIMEOUT"] * (TWO_DIE_TIMEOUT_FACTOR if two_die else 1)
        rc = run_cmd(cmd, run_dir, seed_log, timeout)
        text = seed_log.read_text(errors="replace")
        if rc is None:
            return ("ERROR", f"wall-clock time-out after {timeout:g} s (not a kill), "
                    f"{seed_log}", time.monotonic() - start)
        passed = (rc == 0 and any(line.startswith("TEST PASSED") for line in text.splitlines())
                  and not any(marker in text for marker in run_tests.FAIL_MARKERS))
        # keep the logs, drop the copy and the objects of a finished mutant
        shutil.rmtree(tree, ignore_errors=True)
        shutil.rmtree(obj, ignore_errors=True)
        reason = next((line.strip() for line in text.splitlines()
                       if any(m in line for m in run_tests.FAIL_MARKERS)), f"exit code {rc}")
        if passed:
            return "SURVIVED", f"test passed{moved}, {seed_log}", time.monotonic() - start
        return "KILLED", f"{reason[:120]}{moved}", time.monotonic() - start


def main():
    here = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*", help="run only these mutant ids")
    parser.add_argument("--build", type=Path, default=here / "build")
    cores = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count()
    parser.add_argument("-j", "--jobs", type=int, default=cores or 1)
    parser.add_argument("--base-jobs", type=int, default=0,
                        help="compile jobs of an unmutated two-die build (default: --jobs)")
    parser.add_argument("--locate", action="store_true",
                        help="only find every row's anchor in the RTL; build nothing")
    parser.add_argument("--candidates", nargs=2, metavar=("CONTROL", "ASSIGNMENT"))
    args = parser.parse_args()
    if args.candidates:
        candidates(here, *args.candidates)
        return 0
    for tool in ("verilator", "make", "cp"):
        if not shutil.which(tool):
            print(f"mutants: FAIL ({tool} is not on PATH)")
            return 1

    rows, errors = read_table(here / "dv" / "mutants" / "mutants.tsv")
    for error in errors:
        print(f"ERROR {error}")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: FAIL (no mutant to run)")
        return 1
    if args.locate:
        bad = 0
        for row in rows:
            index, detail = locate(here, row)
            bad += index is None
            where = f"{row['file']}:{row['line']}"
            print(f"{'FOUND' if index is not None else 'MISSING':<8} {row['id']}  {where:<42} "
                  f"{detail if index is None else (detail.strip() or 'at the recorded line')}")
        print(f"mutants: {'FAIL' if bad or errors else 'PASS'} ({len(rows) - bad} of {len(rows)} "
              "anchors found, each once)")
        return 1 if bad or errors else 0
    waived = [row for row in rows if row["verdict"] != "kill"]
    if len(waived) > MAX_WAIVED:
        errors.append(f"{len(waived)} waived mutants, at most {MAX_WAIVED}")
        print(f"ERROR {errors[-1]}")

    build = args.build.resolve()
    (build / "mutants").mkdir(parents=True, exist_ok=True)
    runner = Runner(here, build, max(1, args.jobs), max(1, args.base_jobs or args.jobs))
    results = []
    start = time.monotonic()

    def one(row):
        try:
            status, detail, wall = runner.one(row)
        except Exception as err:  # a script fault fails the mutant, never the whole report
            status, detail, wall = "ERROR", f"script error: {err!r}", 0.0
        if status == "SURVIVED" and row["verdict"] != "kill":
            status = "WAIVED"
            detail = f"{row['verdict'][len('waived: '):]}; {detail}"
        with runner.lock:
            results.append((row["id"], status))
            where = f"{row['file']}:{row['line']}"
            print(f"{status:<8} {row['id']}  {where:<42} {row['test']} seed {row['seed']}  "
                  f"{wall:6.0f} s  {detail}", flush=True)

    # The unmutated two-die builds start first, each as a task of its own; the unit-bench
    # mutants fill the other slots meanwhile, and the two-die mutants come last.
    bases = {}
    for row in rows:
        cfg_path = here / "dv" / "tests" / row["test"] / "test.cfg"
        if cfg_path.exists():
            cfg, error = run_tests.parse_cfg(cfg_path)
            if not error and is_two_die(cfg):
                bases.setdefault(bench_key(cfg), cfg)
    order = sorted(rows, key=lambda row: row["test"].startswith("top/"))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        waits = [pool.submit(runner.base, cfg, None) for cfg in bases.values()]
        list(pool.map(one, order))
        for wait in waits:
            wait.result()

    wall = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    count = {name: sum(1 for _, s in results if s == name)
             for name in ("KILLED", "SURVIVED", "WAIVED", "ERROR")}
    summary = (f"{len(results)} mutants: {count['KILLED']} killed, {count['SURVIVED']} survived, "
               f"{count['WAIVED']} waived, {count['ERROR']} errors; wall {wall:.0f} s, "
               f"cpu {cpu:.0f} s, {args.jobs} jobs")
    if count["SURVIVED"] or count["ERROR"] or errors:
        print(f"mutants: FAIL ({summary})")
        return 1
    print(f"mutants: PASS ({summary})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
