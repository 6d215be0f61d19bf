#!/usr/bin/env python3
"""Work out the macro grid of a RAM from the kit's LEF sizes, apart from the RTL's own table."""

import argparse
import math
import os
import re

HALO_UM = 2.0
FLOP_LIMIT_BITS = 4096
ONE_PORT = ["fakeram7_2048x39", "fakeram7_256x256", "fakeram7_256x32", "fakeram7_256x34",
            "fakeram7_128x64", "fakeram7_64x256", "fakeram7_64x21", "fakeram7_64x25",
            "fakeram7_64x28"]
# The 128-word register file is left out: the router cannot reach its pins cleanly.
TWO_PORT = ["fakeregfile_64x64", "fakeregfile_32x46"]


def lef_size(name):
    path = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms/asap7/lef",
                        name + ".lef")
    with open(path, encoding="utf-8") as handle:
        match = re.search(r"SIZE\s+([\d.]+)\s+BY\s+([\d.]+)", handle.read())
    return float(match.group(1)), float(match.group(2))


def grid(kind, depth, width):
    """Cheapest grid by LEF area with the halo, the first of the table on a tie."""
    best = None
    for name in ONE_PORT if kind == "sp" else TWO_PORT:
        words, bits = (int(value) for value in name.split("_")[1].split("x"))
        size_x, size_y = lef_size(name)
        rows, cols = math.ceil(depth / words), math.ceil(width / bits)
        cost = rows * cols * (size_x + 2 * HALO_UM) * (size_y + 2 * HALO_UM)
        if best is None or cost < best[0] - 1e-6:
            best = (cost, name, words, bits, rows, cols, rows * cols * size_x * size_y)
    return best[1:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("shapes", nargs="+", help="KIND:DEPTH:WIDTH, KIND sp or 1r1w")
    args = parser.parse_args()
    for shape in args.shapes:
        kind, depth, width = shape.split(":")
        depth, width = int(depth), int(width)
        if depth * width <= FLOP_LIMIT_BITS:
            print(f"{shape:16} flops")
            continue
        name, words, bits, rows, cols, area = grid(kind, depth, width)
        print(f"{shape:16} {name:20} {rows} x {cols} = {rows * cols:4d} macros {area:10.1f} um2"
              f"  +{kind.upper().replace('1R1W', 'TP')}_WORDS={words} _BITS={bits} _ROWS={rows}"
              f" _COLS={cols}")


if __name__ == "__main__":
    main()
