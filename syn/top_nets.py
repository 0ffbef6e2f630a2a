#!/usr/bin/env python3
"""Nets of the top's own logic (run by syn/top_extract.tcl).

Reads the Yosys JSON of the configuration's top module after the units were turned into ports
(expose -evert, splitnets -ports: one port per bit, a unit port as <instance>.<port>[bit]) and
writes two files:

DROP   a Yosys selection (one module/wire per line) of the ports that carry no logic of the
       top: an output driven by no cell of the top (a net between two units, or a pin wired
       straight to a unit or from one) and an input that no cell of the top reads.
NETS   one line per net bit that touches a unit port: 1, then its members, each as <unit port
       bit>:<unit direction> (in or out), pin:<pin base name>:<pin direction>, logic (a cell of
       the top reads or drives it) or const (a unit input tied to a constant).

Usage: top_nets.py JSON MODULE DROP NETS
"""
import json
import re
import sys


def base(name):
    """Port name without its bit index."""
    return re.sub(r"\[[0-9]+\]$", "", name)


def main():
    json_path, module_name, drop_path, nets_path = sys.argv[1:5]
    with open(json_path, encoding="utf-8") as handle:
        module = json.load(handle)["modules"][module_name]
    ports = module["ports"]

    driven = set()
    read = set()
    for cell in module["cells"].values():
        directions = cell.get("port_directions", {})
        for pin, bits in cell["connections"].items():
            target = driven if directions.get(pin) == "output" else read
            target.update(bit for bit in bits if isinstance(bit, int))

    drop = []
    members = {}
    for name, port in ports.items():
        bits = port["bits"]
        if len(bits) != 1:
            sys.exit(f"top_nets.py: port {name} has {len(bits)} bits (splitnets -ports missing)")
        bit = bits[0]
        is_unit = "." in name
        top_dir = port["direction"]
        if top_dir == "output":
            if not isinstance(bit, int) or bit not in driven:
                drop.append(name)
        elif not isinstance(bit, int) or bit not in read:
            drop.append(name)
        if is_unit:
            # A unit's output is an input of the top module and the other way round.
            unit_dir = "out" if top_dir == "input" else "in"
            member = f"{name}:{unit_dir}"
        else:
            member = f"pin:{base(name)}:{'in' if top_dir == 'input' else 'out'}"
        key = bit if isinstance(bit, int) else f"const:{name}"
        members.setdefault(key, set()).add(member)

    kinds = {}
    for key, group in members.items():
        if not any(m.count(":") == 1 for m in group):
            continue
        if isinstance(key, int):
            if key in driven or key in read:
                group = group | {"logic"}
        else:
            group = group | {"const"}
        signature = " ".join(sorted(group))
        kinds[signature] = kinds.get(signature, 0) + 1

    with open(drop_path, "w", encoding="utf-8") as handle:
        for name in drop:
            handle.write(f"{module_name}/{name}\n")
    with open(nets_path, "w", encoding="utf-8") as handle:
        for signature, count in sorted(kinds.items()):
            handle.write(f"{count} {signature}\n")


if __name__ == "__main__":
    main()
