#!/usr/bin/env python3
"""Check that every output of the top is a constant or the output of a flop."""

import argparse
import json
import os
import pathlib
import subprocess
import sys

FLOP_TYPES = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce"}
FLOP_OUTPUT = "Q"


def run_yosys(args, json_path):
    params = " ".join(args.param)
    script = "\n".join([
        f"read_slang -f {args.file_list} --top {args.top} {params}",
        f"hierarchy -top {args.top}",
        "proc",
        "flatten",
        "opt_clean",
        # Keep the outputs and the cells that drive them, so the netlist stays small
        "delete o:* %a %ci1 %n",
        f"write_json {json_path}",
    ])
    script_path = json_path.with_suffix(".ys")
    script_path.write_text(script + "\n")
    log_path = json_path.with_suffix(".log")
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log_path, "w") as log:
        result = subprocess.run(["yosys", "-q", "-s", str(script_path)], stdout=log,
                                stderr=subprocess.STDOUT, env=env)
    if result.returncode != 0 or not json_path.exists():
        print(log_path.read_text()[-3000:])
        raise SystemExit(f"yosys failed, see {log_path}")


def check(json_path, top):
    netlist = json.loads(json_path.read_text())
    module = netlist["modules"].get(top)
    if module is None:
        raise SystemExit(f"{json_path}: no module {top}")

    drivers = {}
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) != "output":
                continue
            for bit in bits:
                if isinstance(bit, int):
                    drivers[bit] = (name, cell["type"], port)

    errors = []
    outputs = 0
    for port, info in module["ports"].items():
        if info["direction"] != "output":
            continue
        outputs += 1
        for index, bit in enumerate(info["bits"]):
            if bit in ("0", "1"):
                continue
            if bit not in drivers:
                errors.append(f"{port}[{index}] has no driving cell")
                continue
            name, kind, cell_port = drivers[bit]
            if kind not in FLOP_TYPES or cell_port != FLOP_OUTPUT:
                errors.append(f"{port}[{index}] is driven by {kind} {name}")
    return outputs, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="vd_top")
    parser.add_argument("--file-list", default="rtl/vd_top.f")
    parser.add_argument("--param", action="append", default=[], help="a -GNAME=VALUE option")
    parser.add_argument("--out", required=True, help="folder for the netlist and log")
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    json_path = out / "ports.json"
    json_path.unlink(missing_ok=True)
    run_yosys(args, json_path)
    outputs, errors = check(json_path, args.top)

    for error in errors[:200]:
        print(error)
    if outputs == 0:
        errors.append("no output port found")
    if errors:
        print(f"port flop check failed: {len(errors)} output bits not driven by a flop")
        return 1
    print(f"port flop check passed: {outputs} outputs, each a constant or a flop")
    return 0


if __name__ == "__main__":
    sys.exit(main())
