#!/usr/bin/env python3
"""Word-level cell statistics per unit and per module of an elaborated configuration.

Reads the JSON of Yosys "stat -width -json" taken after the coarse part of synthesis
("synth -run :fine", hierarchy kept; syn/word_stat.tcl writes it) and prints, per unit
(u_top.u_<unit>) and per module, the bits of each class of word-level cell: multiplexers
($mux, $pmux, $bmux, $shiftx, $demux), compares ($eq, $ne, $lt, $le, $gt, $ge), XOR
($xor, $xnor, $reduce_xor, $reduce_xnor), arithmetic ($add, $sub, $alu, $mul, $macc, $neg),
shifts ($shl, $shr, $sshl, $sshr, $shift), flip-flop bits ($dff and its variants) and memory bits
($mem_v2 width x size, from STAT_JSON.mem; a memory still here is flop storage or a macro's
behavioural array, whatever synthesis maps it to). A cell's bits are its annotated width
($mux_64: 64 bits). Usage: syn/word_stat.py STAT_JSON [ROWS]
"""
import json
import re
import sys

CLASSES = [
    ("mux", {"$mux", "$pmux", "$bmux", "$shiftx", "$demux", "$bwmux"}),
    ("compare", {"$eq", "$ne", "$lt", "$le", "$gt", "$ge", "$eqx", "$nex"}),
    ("xor", {"$xor", "$xnor", "$reduce_xor", "$reduce_xnor"}),
    ("arith", {"$add", "$sub", "$alu", "$mul", "$macc", "$neg", "$lcu"}),
    ("shift", {"$shl", "$shr", "$sshl", "$sshr", "$shift"}),
    ("logic", {"$and", "$or", "$not", "$reduce_and", "$reduce_or", "$reduce_bool",
               "$logic_and", "$logic_or", "$logic_not"}),
]
DFF_RE = re.compile(r"^\$(a|s|al|dl)?dff|^\$(s|a)?dffe|^\$dffsr|^\$aldff|^\$sdffc?e?")


def classify(kind):
    if kind.startswith("$mem"):
        return "memcell", 1
    m = re.match(r"^(\$[a-z_0-9]+?)_(\d+)$", kind)
    base, width = (m.group(1), int(m.group(2))) if m else (kind, 1)
    if DFF_RE.match(base):
        return "dff", width
    for name, kinds in CLASSES:
        if base in kinds:
            return name, width
    return ("other" if base.startswith("$") else "submodule"), width


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: word_stat.py STAT_JSON [ROWS]")
    rows = int(sys.argv[2]) if len(sys.argv) > 2 else 30
    with open(sys.argv[1]) as f:
        text = f.read()
    data = json.loads(text[text.index("{"):])
    mem_bits = {}
    with open(sys.argv[1] + ".mem") as f:
        for line in f:
            module, width, size = line.split()
            mem_bits[module.lstrip("\\")] = mem_bits.get(module.lstrip("\\"), 0) + \
                int(width) * int(size)
    cols = ["mux", "compare", "xor", "arith", "shift", "logic", "dff", "mem"]
    units = {}
    mods = []
    for name, mod in data["modules"].items():
        name = name.lstrip("\\")
        path = name.split("$", 1)[1] if "$" in name else name
        m = re.match(r"^[^.]+\.u_top\.(u_[A-Za-z0-9_]+)", path)
        unit = m.group(1) if m else "top"
        bits = dict.fromkeys(cols, 0)
        for kind, count in mod.get("num_cells_by_type", {}).items():
            cls, width = classify(kind)
            if cls in bits:
                bits[cls] += count * width
        bits["mem"] = mem_bits.get(name, 0)
        mods.append((path, bits))
        acc = units.setdefault(unit, dict.fromkeys(cols, 0))
        for c in cols:
            acc[c] += bits[c]
    head = "%-64s" + " %9s" * len(cols)
    print(head % (("unit",) + tuple(cols)))
    for unit in sorted(units, key=lambda u: -sum(units[u].values())):
        print(head % ((unit,) + tuple(units[unit][c] for c in cols)))
    print("\nModules with the most word-level bits (mux + compare + xor + arith + shift + logic):")
    print(head % (("module (instance path)",) + tuple(cols)))
    mods.sort(key=lambda mb: -sum(v for k, v in mb[1].items() if k not in ("dff", "mem")))
    for path, bits in mods[:rows]:
        print(head % ((path[-64:],) + tuple(bits[c] for c in cols)))


if __name__ == "__main__":
    main()
