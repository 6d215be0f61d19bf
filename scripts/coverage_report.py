#!/usr/bin/env python3
"""Merge the simulator's coverage files and report line, branch and cover points of the RTL."""
import argparse
import collections
import glob
import os
import re
import sys

USER_KINDS = ("user", "covergroup")
COVER_PROPERTY = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")
COVERGROUP = re.compile(r"\bcovergroup\s+(\w+)")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)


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


def user_point_name(fields, path):
    """Name a cover property as checker.label and a covergroup bin as group.coverpoint.bin."""
    kind = fields.get("t", "")
    if kind == "user":
        page = fields.get("page", "")
        label = fields.get("o", "")
        if not page.startswith("v_user/") or not label:
            sys.exit(f"{path}: cover point without a checker or a label: {fields}")
        # Verilator names a parameterized copy of a module with a suffix after two underscores
        return page[len("v_user/"):].split("__", 1)[0] + "." + label
    hierarchy = fields.get("h", "")
    if not hierarchy or not fields.get("bin"):
        sys.exit(f"{path}: covergroup bin without a name: {fields}")
    return hierarchy.removeprefix("__vlAnonCG_")


def read_exclusions(path):
    """Lines 'file:line kind reason', with line * for the whole file."""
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


def read_known_issues(path):
    """Name and reason of each line, waiving a point at every corner or NAME@CORNER at one."""
    known = {}
    if not path:
        return known
    if not os.path.exists(path):
        sys.exit(f"known issues file {path} is missing")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            name, _, reason = line.partition("\t")
            known[name.strip()] = reason.strip()
    return known


def declared_points(folders):
    """Cover property labels (checker.label) and covergroup names written in the sources."""
    properties = set()
    groups = set()
    for folder in folders:
        paths = sorted(glob.glob(os.path.join(folder, "*.sv")) + glob.glob(os.path.join(folder, "*.svh")))
        if not paths:
            sys.exit(f"no sources in {folder}")
        for path in paths:
            with open(path, encoding="utf-8") as handle:
                text = re.sub(r"//[^\n]*", "", handle.read())
            modules = [(match.start(), match.group(1)) for match in MODULE.finditer(text)]
            for match in COVER_PROPERTY.finditer(text):
                owners = [name for start, name in modules if start < match.start()]
                if not owners:
                    sys.exit(f"{path}: cover property {match.group(1)} outside a module")
                properties.add(owners[-1] + "." + match.group(1))
            groups.update(match.group(1) for match in COVERGROUP.finditer(text))
    return properties, groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--corner", action="append", required=True,
                        help="NAME=GLOB [GLOB...]: the coverage files of one parameter point")
    parser.add_argument("--rtl", default="rtl", help="folder of the design sources")
    parser.add_argument("--min", type=float, default=90.0, help="required percentage")
    parser.add_argument("--declared", nargs="*", default=[],
                        help="folders whose cover properties and covergroups must appear in the files")
    parser.add_argument("--exclusions", default="")
    parser.add_argument("--known-issues", default="")
    args = parser.parse_args()

    corners = []
    for corner in args.corner:
        name, _, patterns = corner.partition("=")
        paths = sorted({p for pattern in patterns.split() for p in glob.glob(pattern)})
        if not name or not paths:
            sys.exit(f"no coverage files for corner '{corner}'")
        corners.append((name, paths))

    # LINES AND BRANCHES
    # A point is hit when any instance of it was hit in any run at any corner.
    rtl_root = os.path.abspath(args.rtl) + os.sep
    merged = {}
    per_corner = {}
    users = {}
    for corner, paths in corners:
        hits = {}
        points = collections.Counter()
        for path in paths:
            for fields, count in read_points(path):
                kind = fields.get("t", "")
                if kind in USER_KINDS:
                    points[user_point_name(fields, path)] += count
                    continue
                if kind not in ("line", "branch"):
                    sys.exit(f"{path}: coverage of kind '{kind}' is not counted by this report")
                source = os.path.abspath(fields.get("f", ""))
                if not source.startswith(rtl_root):
                    continue
                name = os.path.relpath(source, os.path.dirname(rtl_root.rstrip(os.sep)))
                key = (name, fields.get("l", ""), fields.get("n", ""), kind, fields.get("o", ""))
                hits[key] = hits.get(key, 0) + count
                merged[key] = merged.get(key, 0) + count
        per_corner[corner] = hits
        users[corner] = points

    excluded = read_exclusions(args.exclusions)

    def tally(hits):
        totals = collections.defaultdict(lambda: [0, 0])
        files = collections.defaultdict(lambda: collections.defaultdict(lambda: [0, 0]))
        for (name, line, _, kind, _), count in hits.items():
            if (f"{name}:{line}", kind) in excluded or (f"{name}:*", kind) in excluded:
                continue
            files[name][kind][0] += 1 if count else 0
            files[name][kind][1] += 1
            totals[kind][0] += 1 if count else 0
            totals[kind][1] += 1
        return totals, files

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    def row(label, lines, branches):
        return (f"{label:32} {lines[0]:5}/{lines[1]:<5} {percent(lines):5.1f}%"
                f" {branches[0]:5}/{branches[1]:<5} {percent(branches):5.1f}%")

    totals, files = tally(merged)
    if not totals["line"][1] or not totals["branch"][1]:
        sys.exit("no line or branch points of the design in the coverage files")
    print(f"{'file':32} {'lines':>16} {'branches':>16}")
    for name in sorted(files):
        print(row(name, files[name]["line"], files[name]["branch"]))
    failures = []
    for corner, paths in corners:
        corner_totals, _ = tally(per_corner[corner])
        print(row(f"corner {corner} ({len(paths)} files)", corner_totals["line"], corner_totals["branch"]))
        # Each corner must meet the target on its own, not only the merge of all of them
        for kind in ("line", "branch"):
            if percent(corner_totals[kind]) < args.min:
                failures.append(f"{kind} coverage {percent(corner_totals[kind]):.1f}% at {corner}"
                                f" is below {args.min:g}%")
    print(row("total, all corners", totals["line"], totals["branch"]))
    print(f"{len(excluded)} exclusions")

    # USER POINTS
    # Every point built at a corner must be hit there, or be a known issue by name.
    known = read_known_issues(args.known_issues)
    all_points = set()
    for corner, _ in corners:
        points = users[corner]
        all_points.update(points)
        missed = sorted(name for name, count in points.items() if count == 0)
        print(f"cover points at {corner}: {len(points) - len(missed)} of {len(points)} hit")
        unexplained = 0
        for name in missed:
            reason = known.get(f"{name}@{corner}", known.get(name))
            if reason is None:
                unexplained += 1
                print(f"  not hit: {name}")
            else:
                print(f"  not hit: {name} (known issue: {reason})")
        if unexplained:
            failures.append(f"{unexplained} cover points not hit at {corner} and not known issues")
        # A listed point that is hit should leave the list, which is printed but not failed
        for name in sorted(name for name, count in points.items() if count):
            if f"{name}@{corner}" in known or name in known:
                print(f"  hit but listed as a known issue: {name}")
    for corner, _ in corners:
        absent = sorted(all_points - set(users[corner]))
        if absent:
            print(f"not built at {corner} ({len(absent)} points, their unit is left out at that corner):")
            for name in absent:
                print(f"  not built: {name}")

    if args.declared:
        properties, groups = declared_points(args.declared)
        built_groups = {name.split(".", 1)[0] for name in all_points}
        for name in sorted(properties - all_points):
            failures.append(f"cover property {name} is in the sources but in no coverage file")
        for name in sorted(groups - built_groups):
            failures.append(f"covergroup {name} is in the sources but in no coverage file")

    line_total = percent(totals["line"])
    branch_total = percent(totals["branch"])
    if line_total < args.min:
        failures.append(f"line coverage {line_total:.1f}% is below {args.min:g}%")
    if branch_total < args.min:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.min:g}%")
    if not failures:
        print("coverage passed")
        return 0
    for failure in failures:
        print(failure)
    return 1


if __name__ == "__main__":
    sys.exit(main())
