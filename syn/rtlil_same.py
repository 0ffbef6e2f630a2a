#!/usr/bin/env python3
"""Whether two RTLIL files hold the same design (run by syn/synth_units.sh).

Two cut-outs of one unit from two elaborations of the configuration differ in what does not
change the design: the source locations (src attributes), the counter of generated names
(autoidx) and the numbers in generated names ($procmux$53404, $auto$rtlil.cc:3488:NotGate$2),
which count across the whole configuration and so shift when any other unit changes. Each file is
read with those removed and the generated names numbered in order of first appearance; the exit
status is 0 when the results are equal, 1 otherwise.

Usage: rtlil_same.py A B
"""
import re
import sys

GENERATED = re.compile(r"(\$[^\s$]*\$)([0-9]+)")


def canonical(path):
    """The lines of an RTLIL file without locations, with generated names renumbered."""
    numbers = {}

    def renumber(match):
        key = match.group(0)
        if key not in numbers:
            numbers[key] = len(numbers)
        return f"{match.group(1)}{numbers[key]}"

    lines = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            stripped = line.strip()
            if stripped.startswith("attribute \\src ") or stripped.startswith("autoidx "):
                continue
            lines.append(GENERATED.sub(renumber, line))
    return lines


def main():
    first, second = sys.argv[1:3]
    sys.exit(0 if canonical(first) == canonical(second) else 1)


if __name__ == "__main__":
    main()
