#!/usr/bin/env python3
"""Whether two RTLIL files hold the same design (run by syn/synth_units.sh).

Two cut-outs of one unit from two elaborations of the configuration differ in what does not
change the design: the source locations (src attributes), the counter of generated names
(autoidx), the numbers in generated names ($procmux$53404, $auto$rtlil.cc:3488:NotGate$2),
which count across the whole configuration and so shift when any other unit changes, and the
order in which the modules are written. Each file is read with those removed: its modules are
taken apart, the generated names of each module numbered in order of first appearance in it, and
the modules sorted by name; the exit status is 0 when the results are equal, 1 otherwise.

Usage: rtlil_same.py A B
"""
import re
import sys

GENERATED = re.compile(r"(\$[^\s$]*\$)([0-9]+)")


def canonical_module(lines):
    """One module's lines with its generated names renumbered from 0."""
    numbers = {}

    def renumber(match):
        key = match.group(0)
        if key not in numbers:
            numbers[key] = len(numbers)
        return f"{match.group(1)}{numbers[key]}"

    return [GENERATED.sub(renumber, line) for line in lines]


def canonical(path):
    """The modules of an RTLIL file, without locations, renumbered, sorted by their header."""
    modules = []
    current = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            stripped = line.strip()
            if stripped.startswith("attribute \\src ") or stripped.startswith("autoidx "):
                continue
            current.append(line)
            # Module attributes precede "module"; a module ends with an "end" at column 0.
            if line.rstrip("\n") == "end":
                modules.append(canonical_module(current))
                current = []
    if current:
        modules.append(canonical_module(current))

    def header(module):
        for line in module:
            if line.startswith("module "):
                return line
        return ""

    return sorted(modules, key=header)


def main():
    first, second = sys.argv[1:3]
    sys.exit(0 if canonical(first) == canonical(second) else 1)


if __name__ == "__main__":
    main()
