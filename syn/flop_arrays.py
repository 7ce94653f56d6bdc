#!/usr/bin/env python3
# =============================================================================
# flop_arrays.py : flop arrays and registers of an elaborated build
# =============================================================================

import re
import sys
from collections import defaultdict


def number(value):
    sized = re.match(r"\d+'([01]+)$", value)
    return int(sized.group(1), 2) if sized else int(value)


def instance(module):
    # Elaboration names a module after its first instance path
    return module.split("$", 1)[1] if "$" in module else module


def main():
    if len(sys.argv) != 3:
        print("usage: flop_arrays.py RTLIL MIN_BITS")
        sys.exit(1)
    min_bits = int(sys.argv[2])
    found = []
    groups = defaultdict(int)
    module = None
    cell = None

    # Memories are declared per module, flops are grouped by their output
    # signal with element indices removed
    for line in open(sys.argv[1]):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "module":
            module = fields[1].lstrip("\\")
        elif fields[0] == "memory":
            width = number(fields[fields.index("width") + 1]) if "width" in fields else 1
            size = number(fields[fields.index("size") + 1])
            found.append((width * size, f"{size}x{width}", instance(module), fields[-1]))
        elif fields[0] == "cell":
            cell = {"type": fields[1], "width": 0, "q": None}
        elif cell is not None and fields[0] == "parameter" and fields[1] == "\\WIDTH":
            cell["width"] = number(fields[2])
        elif cell is not None and fields[0] == "connect" and fields[1] == "\\Q":
            signal = re.sub(r"\s*\[\d+(:\d+)?\]$", "", fields[2])
            cell["q"] = re.sub(r"\[\d+\]", "[]", signal)
        elif cell is not None and fields[0] == "end":
            if "dff" in cell["type"] and cell["q"]:
                groups[(instance(module), cell["q"])] += cell["width"]
            cell = None

    for (path, signal), bits in groups.items():
        found.append((bits, "flops", path, signal))
    for bits, shape, path, signal in sorted(found, reverse=True):
        if bits >= min_bits:
            print(f"{bits:>7} {shape:>10}  {path} {signal.lstrip(chr(92))}")


if __name__ == "__main__":
    main()
