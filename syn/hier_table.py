#!/usr/bin/env python3
"""Per-unit table of a hierarchical synthesis (make synth HIER=1): reads the flow's
synth_stat.txt (Yosys stat of the mapped netlist, one section per kept module), adds each
module's cells and area to those of the modules it instantiates, and prints the tree of kept
modules below the top (instance path, cells, area, flip-flops, macros, share of the total cells),
down to MIN_SHARE percent of the total. Usage: syn/hier_table.py SYNTH_STAT [MIN_SHARE]"""
import re
import sys

SECTION = re.compile(r"^=== (.+) ===$")
LINE = re.compile(r"^\s+(\d+)\s+([0-9.E+-]+|-)\s+(\S+)$")
AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\?(.+)': ([0-9.]+)")


def parse(path):
    mods = {}
    cur = None
    for text in open(path):
        m = SECTION.match(text)
        if m:
            name = m.group(1).lstrip("\\")
            cur = None if name == "design hierarchy" else name
            if cur:
                mods[cur] = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0, "children": {}}
            continue
        if cur is None:
            continue
        m = LINE.match(text)
        if not m:
            continue
        count, area, kind = int(m.group(1)), m.group(2), m.group(3).lstrip("\\")
        if kind in ("cells", "wires", "wire", "ports", "port"):
            continue
        mods[cur]["children"].setdefault(kind, 0)
        mods[cur]["children"][kind] += count
    return mods


def main():
    path = sys.argv[1]
    min_share = float(sys.argv[2]) if len(sys.argv) > 2 else 0.5
    mods = parse(path)
    # Cell areas from the stat lines: the area column is the area of all cells of that type.
    areas = {}
    cur = None
    for text in open(path):
        m = SECTION.match(text)
        if m:
            name = m.group(1).lstrip("\\")
            cur = name if name in mods else None
            continue
        m = LINE.match(text)
        if cur and m and m.group(3) not in ("cells", "wires", "wire", "ports", "port"):
            kind = m.group(3).lstrip("\\")
            if kind not in mods and m.group(2) != "-":
                areas.setdefault(cur, 0.0)
                areas[cur] += float(m.group(2))
    memo = {}

    def total(name):
        if name in memo:
            return memo[name]
        mod = mods[name]
        cells, area, flops, macros = 0, areas.get(name, 0.0), 0, 0
        for kind, count in mod["children"].items():
            if kind in mods:
                sub = total(kind)
                cells += count * sub[0]
                area += count * sub[1]
                flops += count * sub[2]
                macros += count * sub[3]
            else:
                cells += count
                if kind.startswith("DFF"):
                    flops += count
                if kind.startswith(("fakeram7_", "fakeregfile_")):
                    macros += count
        memo[name] = (cells, area, flops, macros)
        return memo[name]

    used = {k for m in mods.values() for k in m["children"]}
    tops = [m for m in mods if m not in used]
    if len(tops) != 1:
        sys.exit("hier_table: expected one top module, found %s" % tops)
    top = tops[0]
    grand = total(top)[0]
    print("%-72s %9s %11s %8s %6s %6s" % ("module (instance path)", "cells", "area_um2",
                                          "flops", "macros", "share"))

    def short(name):
        # slang names each instance's module <module>$<top>.<instance path>
        return name.split("$", 1)[1] if "$" in name else name

    def walk(name, depth):
        cells, area, flops, macros = total(name)
        print("%-72s %9d %11.1f %8d %6d %5.1f%%" % ("  " * depth + short(name), cells, area,
                                                   flops, macros, 100.0 * cells / grand))
        kids = [k for k in mods[name]["children"] if k in mods]
        kids.sort(key=lambda k: -total(k)[0])
        for kid in kids:
            if 100.0 * total(kid)[0] / grand >= min_share:
                walk(kid, depth + 1)

    walk(top, 0)
    own = sorted(mods, key=lambda k: -(total(k)[0] - sum(
        c * total(s)[0] for s, c in mods[k]["children"].items() if s in mods)))
    print("\nLargest modules by own cells (submodules excluded):")
    for name in own[:25]:
        sub_cells = sum(c * total(s)[0] for s, c in mods[name]["children"].items() if s in mods)
        print("%-72s %9d" % (short(name), total(name)[0] - sub_cells))


if __name__ == "__main__":
    main()
