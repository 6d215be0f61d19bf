#!/usr/bin/env python3
"""Merge the simulator's coverage files and report line, branch and cover points of the RTL."""
import argparse
import collections
import glob
import os
import sys


def read_points(path):
    """Yield (fields, count) for every point of one coverage file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        first = handle.readline()
        if not first.startswith("# SystemC::Coverage"):
            sys.exit(f"{path}: not a coverage file")
        for number, line in enumerate(handle, start=2):
            line = line.rstrip("\n")
            if not line:
                continue
            if not line.startswith("C '"):
                sys.exit(f"{path}:{number}: unparsed line")
            body, _, count = line[3:].rpartition("' ")
            fields = {}
            for item in body.split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            try:
                yield fields, int(count)
            except ValueError:
                sys.exit(f"{path}:{number}: unparsed count")


def read_exclusions(path):
    """Lines 'file:line kind reason' (line * for the whole file); each carries a reason."""
    excluded = {}
    if not path or not os.path.exists(path):
        return excluded
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a place, a kind and a reason")
            excluded[(words[0], words[1])] = words[2]
    return excluded


def known_issue(path, name):
    if not path or not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split(None, 1)
            if words and words[0] == name:
                return words[1].strip() if len(words) > 1 else ""
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("files", nargs="+", help="coverage files or globs")
    parser.add_argument("--rtl", default="rtl", help="folder of the design sources")
    parser.add_argument("--min", type=float, default=90.0, help="required percentage")
    parser.add_argument("--exclusions", default="")
    parser.add_argument("--known-issues", default="")
    args = parser.parse_args()

    paths = sorted({p for pattern in args.files for p in glob.glob(pattern)})
    if not paths:
        sys.exit("no coverage files found")

    # A point is hit when any instance of it was hit in any run.
    hits = {}
    users = collections.Counter()
    rtl_root = os.path.abspath(args.rtl) + os.sep
    for path in paths:
        for fields, count in read_points(path):
            kind = fields.get("t", "")
            if kind not in ("line", "branch"):
                users[fields.get("page", "") + " " + fields.get("o", "")] += count
                continue
            source = os.path.abspath(fields.get("f", ""))
            if not source.startswith(rtl_root):
                continue
            name = os.path.relpath(source, os.path.dirname(rtl_root.rstrip(os.sep)))
            key = (name, fields.get("l", ""), fields.get("n", ""), kind, fields.get("o", ""))
            hits[key] = hits.get(key, 0) + count

    excluded = read_exclusions(args.exclusions)
    totals = collections.defaultdict(lambda: [0, 0])
    per_file = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
    for (name, line, _, kind, _), count in hits.items():
        if (f"{name}:{line}", kind) in excluded or (f"{name}:*", kind) in excluded:
            continue
        per_file[name][kind][0] += 1 if count else 0
        per_file[name][kind][1] += 1
        totals[kind][0] += 1 if count else 0
        totals[kind][1] += 1
    if not totals["line"][1] or not totals["branch"][1]:
        sys.exit("no line or branch points of the design in the coverage files")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    print(f"{'file':32} {'lines':>16} {'branches':>16}")
    for name in sorted(per_file):
        lines = per_file[name]["line"]
        branches = per_file[name]["branch"]
        print(f"{name:32} {lines[0]:5}/{lines[1]:<5} {percent(lines):5.1f}%"
              f" {branches[0]:5}/{branches[1]:<5} {percent(branches):5.1f}%")
    line_total = percent(totals["line"])
    branch_total = percent(totals["branch"])
    print(f"{'total':32} {totals['line'][0]:5}/{totals['line'][1]:<5} {line_total:5.1f}%"
          f" {totals['branch'][0]:5}/{totals['branch'][1]:<5} {branch_total:5.1f}%")
    print(f"{len(paths)} coverage files, {len(excluded)} exclusions")

    missed = sorted(name for name, count in users.items() if count == 0)
    print(f"cover points: {len(users) - len(missed)} of {len(users)} hit")
    for name in missed:
        print(f"  not hit: {name}")

    failures = []
    if line_total < args.min:
        failures.append(f"line coverage {line_total:.1f}% is below {args.min:g}%")
    if branch_total < args.min:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.min:g}%")
    if missed:
        failures.append(f"{len(missed)} cover points not hit")
    if not failures:
        print("coverage passed")
        return 0
    for failure in failures:
        print(failure)
    reason = known_issue(args.known_issues, "coverage")
    if reason is not None:
        print(f"KNOWN ISSUE coverage: {reason}")
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main())
