#!/usr/bin/env python3
"""Merge the coverage data of the test seeds and report RTL line and branch coverage and the bins.

make test (scripts/run_tests.py --coverage) leaves one Verilator coverage file per seed in the
seed's folder. This script checks that every seed of every selected test has one, merges them
with verilator_coverage, and reports line and branch coverage of the RTL (the files under rtl/)
over the whole design and per unit (one row per folder of rtl/), and every bin of the
testbench's covergroups. Exclusions come from one file, each with its reason. It fails below the
targets, on an unhit bin that is neither excluded nor listed as a known gap, on a missing or
unreadable data file, a data file without RTL coverage, an exclusion without a reason, one whose
anchor is not found or found more than once, one that matches nothing or a reached point, and on
a covergroup of the testbench that no data file holds. A failed seed of a test listed in
dv/tests/known_failing.txt writes no data and is not counted. Definitions, file format and
output: chapter "Build and check flow", make coverage.
  scripts/coverage_report.py [--build B] [--seeds TIER] [tests...]
  scripts/coverage_report.py --locate   (only find every exclusion's anchor in the RTL)
"""

import argparse
import collections
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402  (test.cfg parsing and test selection of make test)

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
EXCLUSIONS = "dv/coverage/exclusions.txt"
# Bins and cover properties that are reachable but that no test hits yet, each with its reason:
# reported as known gaps, not failures; a gap that a test hits is reported so that it is removed.
KNOWN_GAPS = "dv/coverage/known_gaps.txt"
HEADER = "# SystemC::Coverage-3"
# A data line: C '<key>' <count>; the key holds fields of a name and a value, each field opened
# by \001 and its name ended by \002.
DATA_LINE = re.compile(r"^C '((?:\x01[^\x01\x02']+\x02[^\x01']*)+)' (\d+)$")
# Verilator's line points (--coverage-line): a statement block, an arm of an if with an else
# ("elsif" is the taken arm of an if whose else is another if), a case item; its branch points:
# the two arms of an if without an else and of a ?: operator.
LINE_KINDS = {"block", "if", "elsif", "else", "case"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}
# Decision outcomes counted as branches: every arm of an if, a case and a ?: operator.
DECISION_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
ANON = "__vlAnonCG_"
LISTED = 40  # unreached points printed (all of them are in the report file)
# An exclusion of RTL lines names the text of its first line, and optionally the text of the
# line right after it (next "...") or right before it (prev "..."): its anchor. The anchor is
# looked for within ANCHOR_WINDOW lines of the recorded number (the RTL moves as it is edited);
# the exclusion fails when it is not there, or is there more than once (the nearest match may not
# be the line the exclusion was written for).
ANCHOR_WINDOW = 60
CODE_EXCLUSION = re.compile(r'(line|branch|point)\s+(rtl/\S+):(\d+)(?:-(\d+))?'
                            r'(?:\s+(\w+))?\s+"([^"]*)"(?:\s+(next|prev)\s+"([^"]*)")?'
                            r'\s*#\s*(\S.*)')


def fields(key):
    return dict(item.split("\x02", 1) for item in key.split("\x01")[1:])


def read_data(path, errors):
    """Yield (fields, count) of every point of a coverage file; errors gets each fault."""
    try:
        with open(path, encoding="utf-8", errors="replace") as data:
            first = data.readline().rstrip("\n")
            if first != HEADER:
                errors.append(f"{path}: first line is not '{HEADER}'")
                return
            for number, raw in enumerate(data, 2):
                match = DATA_LINE.match(raw.rstrip("\n"))
                if not match:
                    errors.append(f"{path}:{number}: cannot parse: {raw[:120]!r}")
                    return
                yield fields(match.group(1)), int(match.group(2))
    except OSError as err:
        errors.append(f"{path}: {err.strerror}")


def code_point(item):
    """(kind, identity) of an RTL point, kind 'line' or 'branch'; identity (file, line, column,
    type, arm) merges the copies of a point across instances, parameter sets and builds."""
    kind = item.get("t")
    arm = item.get("o", "")
    return kind, (item["f"], int(item.get("l", 0)), int(item.get("n", 0)), kind, arm)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "(rtl)"


def anchor(root, file, first, last, text, side=None, context=""):
    """((first, last), detail) of the lines of an exclusion, moved to where its anchor is now:
    the line within ANCHOR_WINDOW lines of the recorded one whose text, without leading and
    trailing blanks, equals the exclusion's text and, where the exclusion gives a context, whose
    next (side 'next') or previous (side 'prev') line's text equals the context. (None, reason)
    when the anchor is not there or is there more than once; detail names a move."""
    try:
        lines = (root / file).read_text(errors="replace").splitlines()
    except OSError as err:
        return None, f"{file}: {err.strerror}"
    step = {None: 0, "next": 1, "prev": -1}[side]

    def matches(i):
        if lines[i].strip() != text.strip():
            return False
        j = i + step
        return not side or (0 <= j < len(lines) and lines[j].strip() == context.strip())

    hits = [i + 1 for i in range(max(0, first - 1 - ANCHOR_WINDOW),
                                 min(len(lines), first + ANCHOR_WINDOW)) if matches(i)]
    what = f"the text \"{text}\"" + (f" with {side} \"{context}\"" if side else "")
    if not hits:
        return None, (f"{what} is not within {ANCHOR_WINDOW} lines of {file}:{first} (the RTL "
                      "changed: update the exclusion)")
    if len(hits) > 1:
        return None, (f"{what} is {len(hits)} times within {ANCHOR_WINDOW} lines of "
                      f"{file}:{first} (lines {', '.join(str(i) for i in hits)}): the anchor must "
                      "be unique (give or change the exclusion's next or prev context)")
    found = hits[0]
    return (found, last + found - first), ("" if found == first else f"found at line {found}")


def parse_exclusions(path, errors, root=None, located=None):
    """Entries (kind, pattern, arm or None, first, last, reason, text) of the exclusions file:
    'line FILE:LINE[-LINE] "TEXT" # reason', 'branch FILE:LINE[-LINE] [ARM] "TEXT" # reason',
    'point FILE:LINE[-LINE] [ARM] "TEXT" # reason' (line and branch points; TEXT is the text of
    the first line, without its indentation, which places the lines; after it, 'next "TEXT"' or
    'prev "TEXT"' gives the text of the line after or before it, where the first is not unique
    within the window), 'bin
    COVERGROUP.COVERPOINT.BIN # reason' and 'cover INSTANCE.LABEL # reason' (a cover property of
    a checker), the name as a pattern with '*' for any text. located, when given, gets
    (where, recorded line, placed lines or None, detail) of every exclusion of RTL lines."""
    entries = []
    if not path.exists():
        errors.append(f"{path}: not found")
        return entries
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        code = CODE_EXCLUSION.fullmatch(text)
        if code and root is not None:
            where = f"{path.name}:{number}"
            kind, file, first, last, arm, line_text, side, context, reason = code.groups()
            first = int(first)
            last = int(last or first)
            if arm is not None and arm not in DECISION_KINDS:
                errors.append(f"{where}: unknown arm '{arm}'")
                continue
            placed, detail = anchor(root, file, first, last, line_text, side, context or "")
            if located is not None:
                located.append((where, f"{file}:{first}", placed, detail))
            if placed is None:
                errors.append(f"{where}: {detail}")
                continue
            entries.append((kind, file, arm, placed[0], placed[1], reason.strip(), where))
            continue
        body, _, reason = text.partition("#")
        words = body.split()
        where = f"{path.name}:{number}"
        if not reason.strip():
            errors.append(f"{where}: exclusion without '# reason'")
            continue
        if len(words) == 2 and words[0] == "nocode":
            entries.append(("nocode", words[1], None, 0, 0, reason.strip(), where))
            continue
        if len(words) >= 2 and words[0] in ("bin", "cover"):
            # several names on one line share the reason; each must match
            for name in words[1:]:
                entries.append((words[0], name, None, 0, 0, reason.strip(), f"{where} {name}"))
            continue
        errors.append(f"{where}: expected 'line|branch|point rtl/FILE:LINE[-LINE] [ARM] \"TEXT\" "
                      "[next|prev \"TEXT\"] # reason' or 'bin|cover NAME # reason'")
    return entries


def excluded_by(entries, kind, ident):
    path, line, _, _, arm = ident
    for entry in entries:
        ekind, pattern, earm, first, last = entry[:5]
        if (ekind in (kind, "point") and pattern == path and first <= line <= last
                and earm in (None, arm)):
            return entry
    return None


def bin_matches(pattern, name):
    """A bin pattern: '*' stands for any text, every other character for itself (bin names hold
    brackets, as in cp_size.s[7])."""
    regex = ".*".join(re.escape(part) for part in pattern.split("*"))
    return re.fullmatch(regex, name) is not None


def declared_covergroups(root):
    """Names of the covergroups declared in the testbench (dv/)."""
    names = set()
    for path in sorted((root / "dv").rglob("*.sv*")):
        for match in re.finditer(r"^\s*covergroup\s+(\w+)", path.read_text(errors="replace"),
                                 re.MULTILINE):
            names.add(match.group(1))
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    root = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("filters", nargs="*", help="tests as for make test (default: all)")
    parser.add_argument("--build", type=Path, default=root / "build",
                        help="build folder of make test (default: %(default)s)")
    parser.add_argument("--seeds", choices=run_tests.TIERS, default="ci",
                        help="seed tier of that make test (default: %(default)s)")
    parser.add_argument("--locate", action="store_true",
                        help="only find the anchor of every exclusion of RTL lines; read no data")
    args = parser.parse_args()
    if args.locate:
        errors, located = [], []
        parse_exclusions(root / EXCLUSIONS, errors, root, located)
        for where, lines, placed, detail in located:
            shown = detail if placed is None else (detail or "at the recorded line")
            print(f"{'FOUND' if placed else 'REFUSED':<8} {where:<16} {lines:<40} {shown}")
        missing = {where for where, _, placed, _ in located if placed is None}
        for item in errors:
            if item.split(": ", 1)[0] not in missing:
                print("ERROR " + item)
        found = len(located) - len(missing)
        print(f"coverage: {'FAIL' if errors else 'PASS'} ({found} of {len(located)} exclusion "
              "anchors found, each once)")
        return 1 if errors else 0
    build = args.build.resolve()
    out_dir = build / "coverage"
    out_dir.mkdir(parents=True, exist_ok=True)
    errors = []

    # Every seed of every selected test must have left its data file.
    tests = run_tests.select_tests(
        {str(path.parent.relative_to(root)): run_tests.parse_cfg(path)
         for path in sorted((root / "dv" / "tests").glob("**/test.cfg"))}, args.filters)
    if not tests:
        errors.append("no test selected")
    # A seed of a test listed in known_failing.txt that failed wrote no data (the simulation
    # stopped before its final coverage write): it is not counted and is named in a NOTE; any
    # other missing data file is an error.
    known, known_errors = run_tests.parse_known_failing(root / "dv" / "tests" / "known_failing.txt")
    errors += known_errors
    not_counted = []
    files = []
    for test, (cfg, error) in sorted(tests.items()):
        if error:
            errors.append(f"{test}: {error}")
            continue
        for seed in run_tests.tier_seeds(cfg, args.seeds):
            path = build / "tests" / run_tests.short(test) / f"seed{seed}" / run_tests.COVERAGE_FILE
            if path.is_file():
                files.append((test, seed, path))
            elif test in known:
                not_counted.append(f"{test} seed={seed}: no coverage data, not counted (listed in "
                                   "known_failing.txt; a failed seed writes none)")
            else:
                errors.append(f"{test} seed={seed}: no coverage data ({path}); run make test "
                              "with coverage first")

    exclusions = parse_exclusions(root / EXCLUSIONS, errors, root)
    gaps = parse_exclusions(root / KNOWN_GAPS, errors)
    for entry in gaps:
        if entry[0] not in ("bin", "cover"):
            errors.append(f"{KNOWN_GAPS} {entry[6]}: a known gap names a bin or a cover property")
    used = collections.Counter()

    # Each file readable to its last line and holding RTL points of which one at least was hit.
    for test, seed, path in files:
        rtl_points = rtl_hits = 0
        for item, count in read_data(path, errors):
            if item.get("f", "").startswith("rtl/"):
                rtl_points += 1
                rtl_hits += count > 0
        if not rtl_points or not rtl_hits:
            # a test whose RTL has no procedural code (a cell instance) is named in the
            # exclusions ('nocode'); any other test without a reached RTL point fails
            entry = next((e for e in exclusions if e[0] == "nocode" and e[1] == test), None)
            if entry is None or rtl_points:
                errors.append(f"{test} seed={seed}: {path} holds no reached RTL point")
            else:
                used[entry[6]] += 1

    merged = out_dir / "merged.dat"
    merged.unlink(missing_ok=True)
    tool = shutil.which("verilator_coverage")
    if tool is None:
        errors.append("verilator_coverage not found on PATH")
    elif files:
        # verilator_coverage sums the counts of equal points over the files
        cmd = [tool, "--write", str(merged), *(str(path) for _, _, path in files)]
        result = subprocess.run(cmd, capture_output=True, text=True)
        if result.returncode != 0 or not merged.is_file():
            errors.append(f"verilator_coverage --write failed (exit code {result.returncode}): "
                          + (result.stderr or result.stdout).strip()[:500])

    points = {"line": collections.Counter(), "branch": collections.Counter()}
    bins = collections.Counter()  # (covergroup, bin path) -> hits
    covers = collections.Counter()  # cover property (instance.label) -> hits
    bin_files = {}
    if merged.is_file():
        for item, count in read_data(merged, errors):
            kind = item.get("t")
            if kind == "covergroup":
                # a covergroup declared in a class is named __vlAnonCG_<name> in the data
                group = item.get("page", "").removeprefix("v_covergroup/").removeprefix(ANON)
                name = item.get("h", "").removeprefix(ANON)
                if not group or not name:
                    errors.append(f"{merged}: covergroup point without a name: {item}")
                    continue
                bins[(group, name)] += count
                bin_files[(group, name)] = item.get("f", "")
                continue
            path = item.get("f", "")
            if kind == "user" and path.startswith("dv/"):
                # a cover property of a checker: named by its instance and its label, so that
                # the copies of both configurations merge
                label = item.get("o", "")
                scope = item.get("h", "").split(".")
                if not label or len(scope) < 2:
                    errors.append(f"{merged}: cover property without a name: {item}")
                    continue
                name = f"{scope[-2]}.{label}"
                covers[name] += count
                bin_files[("cover", name)] = path
                continue
            if not path.startswith("rtl/"):
                continue
            arm = item.get("o", "")
            if (kind == "line" and arm not in LINE_KINDS) or (kind == "branch"
                                                              and arm not in BRANCH_KINDS):
                errors.append(f"{merged}: RTL point of unknown type {kind}/{arm}: {item}")
                continue
            if kind not in ("line", "branch"):
                errors.append(f"{merged}: RTL point of type {kind} (only line and branch "
                              f"coverage is built): {item}")
                continue
            _, ident = code_point(item)
            if kind == "line":
                points["line"][ident] += count
            if arm in DECISION_KINDS:
                points["branch"][ident] += count

    # Exclusions: a point excluded is counted in neither figure; an excluded point that a test
    # reaches means the exclusion is wrong.
    totals = {}
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])  # lines hit, lines, br hit, br
    missed = {"line": [], "branch": []}
    for kind, column in (("line", 0), ("branch", 2)):
        hit = total = 0
        for ident, count in sorted(points[kind].items()):
            entry = excluded_by(exclusions, kind, ident)
            if entry is not None:
                used[entry[6]] += 1
                if count:
                    errors.append(f"{entry[6]}: excludes {ident[0]}:{ident[1]} {ident[4]}, "
                                  f"which is reached ({count} times)")
                continue
            unit = per_unit[unit_of(ident[0])]
            unit[column + 1] += 1
            total += 1
            if count:
                unit[column] += 1
                hit += 1
            else:
                missed[kind].append(ident)
        totals[kind] = (hit, total)

    bin_lines = []
    unhit = []
    gap_lines = []  # unhit bins listed as known gaps, with their reasons
    gap_unhit = collections.Counter()  # known gap entry -> unhit bins it names

    def known_gap(kind, name, count):
        """True if an unhit bin is a listed known gap."""
        entry = next((e for e in gaps if e[0] == kind and bin_matches(e[1], name)), None)
        if entry is None:
            return False
        used[("gap", entry[6])] += 1
        if count:
            return False
        gap_unhit[entry[6]] += 1
        gap_lines.append(f"{name}: {entry[5]}")
        return True

    groups = collections.defaultdict(lambda: [0, 0, 0])  # hit, total, excluded
    for (group, name), count in sorted(bins.items()):
        entry = next((e for e in exclusions if e[0] == "bin" and bin_matches(e[1], name)), None)
        if entry is not None:
            used[entry[6]] += 1
            groups[group][2] += 1
            if count:
                errors.append(f"{entry[6]}: excludes bin {name}, which is hit ({count} times)")
            continue
        groups[group][1] += 1
        if known_gap("bin", name, count):
            continue
        if count:
            groups[group][0] += 1
        else:
            unhit.append(f"{group}: {name} ({bin_files[(group, name)]})")
    for name, count in sorted(covers.items()):
        entry = next((e for e in exclusions if e[0] == "cover" and bin_matches(e[1], name)),
                     None)
        group = "cover properties"
        if entry is not None:
            used[entry[6]] += 1
            groups[group][2] += 1
            if count:
                errors.append(f"{entry[6]}: excludes cover property {name}, which is hit "
                              f"({count} times)")
            continue
        groups[group][1] += 1
        if known_gap("cover", name, count):
            continue
        if count:
            groups[group][0] += 1
        else:
            unhit.append(f"{group}: {name} ({bin_files[('cover', name)]})")
    for group, (hit, total, skipped) in sorted(groups.items()):
        bin_lines.append(f"  {group:28} {hit:5} of {total:5} bins hit"
                         + (f", {skipped} excluded" if skipped else ""))
    for name in sorted(declared_covergroups(root) - set(groups)):
        errors.append(f"covergroup {name} of the testbench is in no coverage data file")
    for entry in exclusions:
        if not used[entry[6]]:
            errors.append(f"{entry[6]}: exclusion matches no point")
    gap_hit = []  # listed gaps whose bins are all hit: to be removed from the list
    for entry in gaps:
        if not used[("gap", entry[6])]:
            errors.append(f"{KNOWN_GAPS} {entry[6]}: known gap matches no bin")
        elif not gap_unhit[entry[6]]:
            gap_hit.append(f"{entry[6]} ({entry[1]}): every bin it names is hit, remove it")

    # Report
    line_hit, line_total = totals.get("line", (0, 0))
    br_hit, br_total = totals.get("branch", (0, 0))
    line_pct, br_pct = percent(line_hit, line_total), percent(br_hit, br_total)
    text = [f"coverage: {len(files)} data files of {len(tests)} tests merged into {merged}",
            "", f"{'unit (rtl/)':16} {'lines':>18} {'branches':>18}"]
    for unit, (lh, lt, bh, bt) in sorted(per_unit.items()):
        text.append(f"{unit:16} {lh:6}/{lt:6} {percent(lh, lt):5.1f}% "
                    f"{bh:6}/{bt:6} {percent(bh, bt):5.1f}%")
    text.append(f"{'whole RTL':16} {line_hit:6}/{line_total:6} {line_pct:5.1f}% "
                f"{br_hit:6}/{br_total:6} {br_pct:5.1f}%")
    text += ["", "cover points (bins of the testbench's covergroups, its cover properties):",
             *bin_lines]
    details = []
    for kind in ("line", "branch"):
        details.append(f"unreached {kind} points ({len(missed[kind])}):")
        details += [f"  {path}:{line}:{col} {arm}" for path, line, col, _, arm in missed[kind]]
    details.append(f"unhit bins ({len(unhit)}):")
    details += ["  " + name for name in unhit]
    details.append(f"known gaps, unhit bins listed in {KNOWN_GAPS} ({len(gap_lines)}):")
    details += ["  " + line for line in gap_lines]
    details += ["NOTE known gap " + line for line in gap_hit]
    failures = list(errors)
    if line_pct < LINE_TARGET:
        failures.append(f"line coverage {line_pct:.1f}% is below the target {LINE_TARGET:.0f}%")
    if br_pct < BRANCH_TARGET:
        failures.append(f"branch coverage {br_pct:.1f}% is below the target "
                        f"{BRANCH_TARGET:.0f}%")
    if unhit:
        failures.append(f"{len(unhit)} bins not hit and not excluded")
    verdict = (f"coverage: {'FAIL' if failures else 'PASS'} (lines {line_pct:.1f}%, branches "
               f"{br_pct:.1f}%, targets {LINE_TARGET:.0f}% and {BRANCH_TARGET:.0f}%; "
               f"{len(unhit)} unhit bins, {len(gap_lines)} known gaps)")
    report = out_dir / "report.txt"
    report.write_text("\n".join(text + [""] + details + [""] + ["ERROR " + item for item in
                                                                  failures] + [verdict]) + "\n")
    print("\n".join(text))
    for kind in ("line", "branch"):
        shown = missed[kind][:LISTED]
        print(f"\nunreached {kind} points: {len(missed[kind])}"
              + (f" (first {len(shown)}; all in {report})" if len(shown) < len(missed[kind])
                 else ""))
        for path, line, col, _, arm in shown:
            print(f"  {path}:{line}:{col} {arm}")
    print(f"\nunhit bins: {len(unhit)}")
    for name in unhit:
        print("  " + name)
    print(f"\nknown gaps (unhit, listed in {KNOWN_GAPS}): {len(gap_lines)}")
    for line in gap_lines:
        print("  " + line)
    for line in gap_hit:
        print("NOTE known gap " + line)
    for item in not_counted:
        print("NOTE " + item)
    for item in failures:
        print("ERROR " + item)
    print(f"report: {report}")
    print(verdict)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
