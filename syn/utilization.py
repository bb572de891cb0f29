#!/usr/bin/env python3
"""Print the core utilization for one unit's layout.

The usual figure is used unless the unit's pins would not fit the edge of
that die. The pin placer finds about 9.5 places per um of die edge on
ASAP7 (M4 and M5), and we keep 15 % spare.
"""

import argparse
import math
import re
import sys
from pathlib import Path

PLACES_PER_UM = 9.5
SPARE = 1.15
PORT = re.compile(r"^\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*([^;]+);")


def port_bits(netlist, top):
    bits = 0
    inside = False
    for line in netlist.open():
        if line.startswith("module "):
            inside = line.split()[1].split("(")[0] == top
            continue
        if inside and line.startswith("endmodule"):
            return bits
        match = PORT.match(line) if inside else None
        if match:
            width = 1 if match.group(2) is None else abs(int(match.group(2)) - int(match.group(3))) + 1
            bits += width * len(match.group(4).split(","))
    sys.exit(f"utilization: no module {top} in {netlist}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("summary", type=Path, help="summary.txt of the synthesis run")
    parser.add_argument("--top", required=True)
    parser.add_argument("--usual", type=float, default=40.0)
    args = parser.parse_args()

    area = None
    for line in args.summary.read_text().splitlines():
        if line.startswith("area_um2 "):
            area = float(line.split()[1])
    if area is None:
        sys.exit(f"utilization: no area in {args.summary}")

    pins = port_bits(args.netlist, args.top)
    side = pins * SPARE / PLACES_PER_UM / 4
    utilization = min(args.usual, 100.0 * area / (side * side))
    print(f"{math.floor(utilization)}")


if __name__ == "__main__":
    main()
