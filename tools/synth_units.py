#!/usr/bin/env python3
"""Count the cells, registers and area of each top-level unit in a flat netlist."""

import argparse
import collections
import re
import sys

# RAM macros read from Liberty name their read data rd_out or rdata_out.
MACRO_OUTPUT_PINS = {"rd_out", "rdata_out"}
OUTPUT_PINS = {"Y", "QN", "Q", "SN", "CON", "CO", "H", "L", "rd_data", "rdata"} | MACRO_OUTPUT_PINS
CLOCK_PINS = {"CLK", "clk", "rclk", "wclk"}
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*?)\),?$")
USAGE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)\s*$")


def unit_of(name):
    match = re.match(r"\\?(u_[A-Za-z0-9_]+)[.]", name)
    return match.group(1) if match else None


def nets_of(text):
    text = text.strip()
    if text.startswith("{"):
        text = text[1:-1]
    return [net.strip() for net in text.split(",") if net.strip()]


def read_netlist(path):
    cells = []
    with open(path, encoding="utf-8") as handle:
        current = None
        for line in handle:
            if current is None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    current = {"type": match.group(1), "name": match.group(2), "pins": {}}
                continue
            if line.strip() == ");":
                cells.append(current)
                current = None
                continue
            match = PIN.match(line)
            if not match:
                sys.exit(f"unparsed netlist line: {line.strip()}")
            current["pins"][match.group(1)] = nets_of(match.group(2))
    if current is not None:
        sys.exit("netlist ends inside an instance")
    return cells


def read_areas(path):
    areas = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            match = USAGE.match(line)
            if match and int(match.group(1)) > 0:
                areas[match.group(3)] = float(match.group(2)) / int(match.group(1))
    return areas


def attribute(cells):
    driver = {}
    for index, cell in enumerate(cells):
        outputs = [pin for pin in cell["pins"] if pin in OUTPUT_PINS]
        if not outputs:
            sys.exit(f"no known output pin on {cell['type']} {cell['name']}")
        for pin in outputs:
            for net in cell["pins"][pin]:
                driver[net] = index

    # Every register and RAM box belongs to the unit in its name. Logic goes
    # to the unit of the nearest register or box that it feeds.
    owner = [None] * len(cells)
    frontier = collections.deque()
    for index, cell in enumerate(cells):
        if any(pin in CLOCK_PINS for pin in cell["pins"]):
            owner[index] = unit_of(cell["name"]) or "(top)"
            frontier.append(index)
    while frontier:
        index = frontier.popleft()
        cell = cells[index]
        for pin, nets in cell["pins"].items():
            if pin in OUTPUT_PINS or pin in CLOCK_PINS:
                continue
            for net in nets:
                source = driver.get(net)
                if source is not None and owner[source] is None:
                    owner[source] = owner[index]
                    frontier.append(source)
    return [unit or "(ports)" for unit in owner]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("cell_usage", help="cell count and area by library cell")
    args = parser.parse_args()

    cells = read_netlist(args.netlist)
    areas = read_areas(args.cell_usage)
    owners = attribute(cells)

    totals = collections.defaultdict(lambda: [0, 0, 0, 0.0, 0.0])
    for cell, unit in zip(cells, owners):
        row = totals[unit]
        if cell["type"].startswith("vd_ram_"):
            row[2] += 1
            continue
        if cell["type"] not in areas:
            sys.exit(f"no area for {cell['type']}")
        if any(pin in MACRO_OUTPUT_PINS for pin in cell["pins"]):
            row[2] += 1
            row[4] += areas[cell["type"]]
            continue
        row[0] += 1
        row[3] += areas[cell["type"]]
        if any(pin in CLOCK_PINS for pin in cell["pins"]):
            row[1] += 1

    print(f"{'unit':<14} {'cells':>8} {'registers':>10} {'RAMs':>5} {'area (um2)':>11} {'RAM area':>10}")
    for unit in sorted(totals):
        cells_count, registers, rams, area, ram_area = totals[unit]
        print(f"{unit:<14} {cells_count:>8} {registers:>10} {rams:>5} {area:>11.1f} {ram_area:>10.1f}")
    all_cells = sum(row[0] for row in totals.values())
    all_registers = sum(row[1] for row in totals.values())
    all_rams = sum(row[2] for row in totals.values())
    all_area = sum(row[3] for row in totals.values())
    all_ram_area = sum(row[4] for row in totals.values())
    print(f"{'total':<14} {all_cells:>8} {all_registers:>10} {all_rams:>5} {all_area:>11.1f}"
          f" {all_ram_area:>10.1f}")


if __name__ == "__main__":
    main()
