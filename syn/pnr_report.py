import argparse
import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


CORNER_CHECKS = [("setup", "WC"), ("setup", "BC"), ("hold", "WC"), ("hold", "BC")]


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is {value!r}, not a number")
    return value


def corner_slack(path):
    slack = {}
    for line in read(path).splitlines():
        match = re.fullmatch(r"(setup|hold) (WC|BC) (-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse {line!r}")
        slack[match[1], match[2]] = float(match[3])
    for key in CORNER_CHECKS:
        if key not in slack:
            raise ReportError(f"{path} has no {key[0]} slack at {key[1]}")
    return slack


def register_slack(path):
    slacks = []
    for line in read(path).splitlines():
        match = re.match(r"\S+ \(.*\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+)", line.strip())
        if match:
            slacks.append(float(match[1]))
    if not slacks:
        if "No paths found" in read(path):
            return None
        raise ReportError(f"{path} has no path")
    return min(slacks)


def antenna_count(path):
    nets = pins = None
    for line in read(path).splitlines():
        match = re.search(r"\[INFO ANT-000([12])\] Found (\d+) (net|pin) violations", line)
        if match:
            if match[3] == "net":
                nets = int(match[2])
            else:
                pins = int(match[2])
    if nets is None or pins is None:
        raise ReportError(f"{path} has no antenna check result")
    return nets, pins


def clock_latency(path):
    latency = {}
    corner = None
    for line in read(path).splitlines():
        heading = re.fullmatch(r"corner (WC|BC)", line.strip())
        if heading:
            corner = heading[1]
            continue
        match = re.fullmatch(r"(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?) latency", line.strip())
        if match and corner:
            low, high = latency.get(corner, (float("inf"), float("-inf")))
            latency[corner] = (min(low, float(match[1])), max(high, float(match[2])))
    for corner in ["WC", "BC"]:
        if corner not in latency:
            raise ReportError(f"{path} has no clock latency at {corner}")
    return latency


def runs(path):
    rows = []
    for line in read(path).splitlines():
        match = re.fullmatch(r"(\S+)\s+(\d+) s\s+(\d+) MB exit (\d+)", line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse {line!r}")
        rows.append((match[1], int(match[2]), int(match[3]), int(match[4])))
    if not rows:
        raise ReportError(f"{path} lists no run")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="layout folder of one block")
    parser.add_argument("top")
    args = parser.parse_args()

    reports = args.work / "reports/asap7" / args.top / "base"
    logs = args.work / "logs/asap7" / args.top / "base"
    try:
        slack = corner_slack(reports / "6_corner_slack.rpt")
        internal = register_slack(reports / "6_setup_wc_registers.rpt")
        finish_path = logs / "6_report.json"
        finish = json.loads(read(finish_path))
        route_path = logs / "5_2_route.json"
        route = json.loads(read(route_path))
        area = metric(finish, finish_path, "finish__design__instance__area__stdcell")
        utilization = metric(finish, finish_path, "finish__design__instance__utilization")
        macros = metric(finish, finish_path, "finish__design__instance__count__macros")
        core_area = metric(finish, finish_path, "finish__design__core__area")
        drc = metric(route, route_path, "detailedroute__route__drc_errors")
        antenna_nets, antenna_pins = antenna_count(logs / "5_2_route.log")
        steps = runs(args.work / "runs.txt")
        latency = clock_latency(reports / "6_clock_latency.rpt")
    except (ReportError, json.JSONDecodeError) as error:
        print(f"layout report failed: {error}")
        return 1

    checks = [
        (f"{kind.capitalize()} slack at {corner} (ps)", f"{slack[kind, corner]:.2f}",
         slack[kind, corner] >= 0)
        for kind, corner in CORNER_CHECKS
    ]
    checks += [
        ("Setup slack at WC, flop to flop (ps)",
         "none" if internal is None else f"{internal:.2f}", None),
        ("Routing DRC violations", f"{drc}", drc == 0),
        ("Antenna violations (nets, pins)", f"{antenna_nets}, {antenna_pins}", None),
        ("Standard cell area (um2)", f"{area:.1f}", None),
        ("Core area (um2)", f"{core_area:.1f}", None),
        ("Utilization", f"{100 * utilization:.1f} %", None),
        ("Macros", f"{macros}", None),
        ("Clock insertion at WC, min to max (ps)",
         f"{latency['WC'][0]:.1f} to {latency['WC'][1]:.1f}", None),
        ("Clock insertion at BC, min to max (ps)",
         f"{latency['BC'][0]:.1f} to {latency['BC'][1]:.1f}", None),
    ]
    print(f"Layout of {args.top} ({args.work})")
    for label, value, met in checks:
        verdict = "" if met is None else ("met" if met else "MISSED")
        print(f"{label:42} {value:>14}  {verdict}")
    for step, seconds, megabytes, status in steps:
        print(f"Run {step:30} {seconds:>8} s {megabytes:>7} MB  exit {status}")

    missed = [label for label, _, met in checks if met is False]
    failed = [step for step, _, _, status in steps if status]
    if missed or failed:
        print("layout targets missed: " + ", ".join(missed + [f"{step} failed" for step in failed]))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
