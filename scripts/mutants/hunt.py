#!/usr/bin/env python3
"""Run tests on mutant copies until the first failure, to find a catching test or fill the top column."""

import argparse
import concurrent.futures
import glob
import os
import shutil
import subprocess
import sys
import threading

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "scripts"))

import mutate  # noqa: E402
import run_tests  # noqa: E402

TOP_LIST = "dv/tests/top.list"
SECONDS_FILE = "dv/mutants/top_seconds.tsv"
UNKNOWN_SECONDS = 120.0


def environment():
    values = {}
    for variable in ("SIM_RUN", "SIM_BUILD_CHECK", "SIM_RANDOM_INIT"):
        values[variable] = os.environ.get(variable, "")
        if not values[variable]:
            sys.exit(f"{variable} is not set: run this through make")
    return values


def all_lists():
    lists = ["dv/tests/tests.list"] + sorted(glob.glob("dv/unit/*/tests.list")) + [TOP_LIST]
    return [path for path in lists if os.path.exists(path)]


def read_seconds():
    seconds = {}
    if os.path.exists(SECONDS_FILE):
        with open(SECONDS_FILE, encoding="utf-8") as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) == 2 and fields[1] != "seconds":
                    seconds[fields[0]] = float(fields[1])
    return seconds


def write_seconds(seconds):
    with open(SECONDS_FILE, "w", encoding="utf-8") as handle:
        handle.write("case\tseconds\n")
        for name in sorted(seconds):
            handle.write(f"{name}\t{seconds[name]:.1f}\n")


class Runner:
    def __init__(self, args):
        self.args = args
        self.sim = environment()
        self.lock = threading.Lock()
        self.baseline = {}
        self.baseline_events = {}
        self.seconds = read_seconds()
        os.makedirs(args.out, exist_ok=True)

    def run_one(self, name, root, log_dir, reuse=False):
        """Run one test under root and return its status and seconds."""
        results = os.path.join(log_dir, f"{name}.result")
        os.makedirs(log_dir, exist_ok=True)
        if reuse and os.path.exists(results):
            with open(results, encoding="utf-8") as handle:
                fields = handle.readline().rstrip("\n").split("\t")
            if len(fields) >= 3 and fields[1] in ("PASS", "FAIL", "TIMEOUT"):
                return fields[1], float(fields[2])
        command = [sys.executable, "scripts/run_tests.py"]
        for path in all_lists():
            command += ["--list", path]
        command += [
            "--only", name, "--root", root, "--log-dir", log_dir, "--results", results,
            "--jobs", "1", "--timeout", str(self.args.timeout),
            "--run", self.sim["SIM_RUN"], "--random-init", self.sim["SIM_RANDOM_INIT"],
            "--check-build", self.sim["SIM_BUILD_CHECK"],
        ]
        with open(os.path.join(log_dir, f"{name}.runner"), "w", encoding="utf-8") as handle:
            subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, check=False)
        try:
            with open(results, encoding="utf-8") as handle:
                fields = handle.readline().rstrip("\n").split("\t")
            return fields[1], float(fields[2])
        except (OSError, IndexError, ValueError):
            return "RUNNER-ERROR", 0.0

    def passes_unchanged(self, name):
        """Whether the test passes on the unchanged RTL, run once and kept."""
        with self.lock:
            if name in self.baseline:
                return self.baseline[name]
            event = self.baseline_events.get(name)
            owner = event is None
            if owner:
                event = self.baseline_events[name] = threading.Event()
        if not owner:
            event.wait()
            return self.baseline[name]
        status, seconds = self.run_one(name, ROOT, os.path.join(self.args.out, "baseline"), reuse=True)
        with self.lock:
            self.baseline[name] = status == "PASS"
            if status == "PASS" and name in self.top_names:
                self.seconds[name] = seconds
        event.set()
        return self.baseline[name]

    def copy_tree(self, row_id):
        directory = os.path.join(self.args.out, row_id)
        # keep the logs, so that an interrupted search resumes
        os.makedirs(os.path.join(directory, "log"), exist_ok=True)
        for entry in os.listdir(directory):
            path = os.path.join(directory, entry)
            if os.path.islink(path):
                os.unlink(path)
            elif entry == "rtl":
                shutil.rmtree(path)
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(directory, "rtl"))
        for entry in os.listdir(ROOT):
            if entry not in ("rtl", "build") and not entry.startswith("."):
                os.symlink(os.path.join(ROOT, entry), os.path.join(directory, entry))
        applied = subprocess.run(
            [sys.executable, os.path.join(HERE, "mutate.py"), "apply", "--table", self.args.table,
             "--root", directory, row_id],
            cwd=ROOT, capture_output=True, text=True, check=False,
        )
        with open(os.path.join(directory, "apply.log"), "w", encoding="utf-8") as handle:
            handle.write(applied.stdout + applied.stderr)
        return directory, applied.returncode

    def hunt(self, row, names):
        """Run names in order on the mutant until one fails where it passes unchanged."""
        row_id = row["id"]
        directory, code = self.copy_tree(row_id)
        if code == 3:
            return row_id, "line-gone", "", []
        if code != 0:
            return row_id, "apply-error", "", []
        notes = []
        for count, name in enumerate(names):
            if self.args.budget and count >= self.args.budget:
                return row_id, "deferred", "", notes
            status, seconds = self.run_one(name, directory, os.path.join(directory, "log"), reuse=True)
            if status == "BUILD-ERROR":
                return row_id, "no-build", name, notes
            if status == "PASS":
                with self.lock:
                    if name in self.top_names and name not in self.seconds:
                        self.seconds[name] = seconds
                continue
            if status != "FAIL":
                notes.append(f"{name}:{status}")
                continue
            if self.passes_unchanged(name):
                return row_id, "killed", name, notes
            notes.append(f"{name}:fails-unchanged")
        return row_id, "survived", "", notes


def unit_names(unit):
    path = os.path.join("dv/unit", unit, "tests.list")
    return [test.name for test in run_tests.read_list(path)] if os.path.exists(path) else []


def top_order(row, top_tests, seconds):
    """Own test first, then cases named after the unit, then the rest by run time."""
    names = [test.name for test in top_tests]
    first = [row["test"]] if row["test"] in names else []
    unit = [name for name in names if f"_{row['unit']}" in name and name not in first]

    def cost(test):
        return seconds.get(test.name, test.timeout or UNKNOWN_SECONDS)

    rest = [test.name for test in sorted(top_tests, key=cost) if test.name not in first + unit]
    return first + unit + rest


def write_table(path, rows):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\t".join(mutate.COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in mutate.COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["find", "top"])
    parser.add_argument("ids", nargs="*", help="rows to run; top mode defaults to rows with no top value")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--out", default="build/mutants-hunt")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=float, default=300.0)
    parser.add_argument("--budget", type=int, default=0, help="stop a row after this many tests, 0 for no limit")
    args = parser.parse_intermixed_args()
    os.chdir(ROOT)

    rows = mutate.read_table(args.table)
    top_tests = run_tests.read_list(TOP_LIST)
    runner = Runner(args)
    runner.top_names = {test.name for test in top_tests}
    if args.ids:
        chosen = sorted((row for row in rows if row["id"] in args.ids), key=lambda row: args.ids.index(row["id"]))
    elif args.mode == "top":
        chosen = [row for row in rows if row["top"] == "" and row["status"] != "line-gone"]
    else:
        chosen = [row for row in rows if row["status"] == "new"]

    plans = {}
    for row in chosen:
        if args.mode == "find":
            plans[row["id"]] = unit_names(row["unit"]) + top_order(row, top_tests, runner.seconds)
        else:
            plans[row["id"]] = top_order(row, top_tests, runner.seconds)

    log_path = os.path.join(args.out, f"{args.mode}.tsv")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(runner.hunt, row, plans[row["id"]]) for row in chosen]
        for future in concurrent.futures.as_completed(futures):
            row_id, status, name, notes = future.result()
            print(f"{row_id}\t{status}\t{name}\t{' '.join(notes)}", flush=True)
            with runner.lock:
                with open(log_path, "a", encoding="utf-8") as handle:
                    handle.write(f"{row_id}\t{status}\t{name}\t{' '.join(notes)}\n")
                current = mutate.read_table(args.table)
                for row in current:
                    if row["id"] != row_id:
                        continue
                    if args.mode == "find" and status == "killed":
                        row["test"] = name
                        row["status"] = "enabled"
                        if name in runner.top_names:
                            row["top"] = "yes"
                    elif args.mode == "find" and status == "survived":
                        row["top"] = "no"
                    elif args.mode == "top" and status in ("killed", "survived"):
                        row["top"] = "yes" if status == "killed" else "no"
                write_table(args.table, current)
                if args.mode == "top":
                    write_seconds(runner.seconds)


if __name__ == "__main__":
    main()
