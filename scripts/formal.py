#!/usr/bin/env python3
"""Run every SymbiYosys proof under dv/formal (make formal).

Each dv/formal/<block>.sby is one proof per task (or one proof if it has no tasks). The proofs run
in parallel, JOBS at a time, each in BUILD/formal/<block>[_<task>]. A proof passes only if sby
exits 0 and its status file says PASS; FAIL, UNKNOWN (an undecided induction), ERROR, a time-out
or a missing tool is a failure. One line per proof with its result and wall time; the run closes
with "formal: PASS (N proofs ...)" or "formal: FAIL (N of M proofs failed)" and exits 1 on any
failure. See doc/flow.rst.
"""

import argparse
import os
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TIMEOUT = 900  # wall-clock seconds per proof


def tasks_of(sby):
    """Task names of a .sby file ([None] when it has none)."""
    proc = subprocess.run(["sby", "--dumptasks", str(sby)], capture_output=True, text=True,
                          check=False)
    if proc.returncode != 0:
        raise RuntimeError(f"sby --dumptasks {sby} failed: {proc.stderr.strip()}")
    names = [line.strip() for line in proc.stdout.splitlines() if line.strip()]
    return names or [None]


def run_proof(sby, task, work, timeout):
    """Run one proof; return (passed, detail, wall seconds, log path)."""
    name = sby.stem + (f"_{task}" if task else "")
    workdir = work / name
    log = work / f"{name}.log"
    cmd = ["sby", "-f", "-d", str(workdir), str(sby)] + ([task] if task else [])
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=sby.parent, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            rc = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return False, f"timed out after {timeout} s", time.monotonic() - start, log
    wall = time.monotonic() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NO-STATUS"
    if rc == 0 and status == "PASS":
        return True, "PASS", wall, log
    return False, f"{status} (sby exit code {rc})", wall, log


def main():
    here = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("filters", nargs="*", help="run proofs whose name contains this text")
    parser.add_argument("--build", type=Path, default=here / "build")
    cores = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count()
    parser.add_argument("-j", "--jobs", type=int, default=cores or 1)
    parser.add_argument("--timeout", type=int, default=TIMEOUT,
                        help="wall-clock seconds per proof (default: %(default)s)")
    args = parser.parse_args()

    for tool in ("sby", "yosys", "yosys-abc", "yosys-smtbmc", "yices-smt2"):
        if not shutil.which(tool):
            print(f"formal: FAIL ({tool} is not on PATH)")
            return 1

    work = (args.build / "formal").resolve()
    work.mkdir(parents=True, exist_ok=True)
    proofs = []
    try:
        for sby in sorted((here / "dv" / "formal").glob("*.sby")):
            for task in tasks_of(sby):
                name = sby.stem + (f" {task}" if task else "")
                if not args.filters or any(f in name for f in args.filters):
                    proofs.append((name, sby, task))
    except RuntimeError as err:
        print(f"formal: FAIL ({err})")
        return 1
    if not proofs:
        print("formal: FAIL (no proof found)")
        return 1

    lock = threading.Lock()
    results = []
    start = time.monotonic()

    def one(item):
        name, sby, task = item
        try:
            passed, detail, wall, log = run_proof(sby, task, work, args.timeout)
        except OSError as err:
            passed, detail, wall, log = False, f"could not run: {err!r}", 0.0, "-"
        with lock:
            results.append((name, passed))
            word = "PASS" if passed else "FAIL"
            extra = "" if passed else f"  {detail}"
            print(f"{word}  {name:<28} {wall:7.1f} s  {log}{extra}", flush=True)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(one, proofs))

    wall = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime
    failed = [name for name, passed in results if not passed]
    if failed:
        print(f"formal: FAIL ({len(failed)} of {len(results)} proofs failed: {', '.join(failed)}; "
              f"wall {wall:.0f} s, cpu {cpu:.0f} s)")
        return 1
    print(f"formal: PASS ({len(results)} proofs; wall {wall:.0f} s, cpu {cpu:.0f} s, "
          f"{args.jobs} jobs)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
