#!/usr/bin/env python3
"""Find the logic lines of RTL files, mutate them and keep the mutant table."""

import argparse
import subprocess
import collections
import hashlib
import math
import os
import re
import sys

COLUMNS = ["id", "file", "line", "old", "new", "unit", "test", "status", "top"]

SKIP_START = re.compile(
    r"^\s*(input|output|inout|parameter|localparam|module|endmodule|function|endfunction|"
    r"task|endtask|generate|endgenerate|genvar|integer|for|initial|always|assert|assume|"
    r"cover|property|endproperty|sequence|endsequence|`)\b"
)
DECLARATION = re.compile(r"^\s*(reg|wire|logic)\b")
INSTANCE_PORT = re.compile(r"^\s*\.\w+\s*\(")
SYSTEM_TASK = re.compile(r"\$\w+")
CASE_ITEM = re.compile(r"^\s*[\w'{}, ]+:\s*(\w|begin)")
CONTROL_TARGET = re.compile(
    r"^\s*(assign\s+|wire\s+(\[[^\]]*\]\s*)?)?"
    r"(\w*(state|valid|ready|_en|we|push|pop|stall|grant|req|busy|done|last|full|empty|clear)\w*)"
    r"(\s*\[[^\]]*\])?\s*<?=[^=]"
)


def logic_lines(path):
    """Yield (line number, text) of the lines that hold logic."""
    in_block_comment = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            code = text
            if in_block_comment:
                if "*/" not in code:
                    continue
                code = code.split("*/", 1)[1]
                in_block_comment = False
            if "/*" in code:
                in_block_comment = "*/" not in code.split("/*", 1)[1]
                code = code.split("/*", 1)[0]
            code = code.split("//", 1)[0]
            if not code.strip() or "\t" in text:
                continue
            if SKIP_START.match(code) or INSTANCE_PORT.match(code) or SYSTEM_TASK.search(code):
                continue
            if DECLARATION.match(code) and "=" not in code:
                continue
            yield number, text, code


def is_control(code):
    return bool(
        re.search(r"\b(if|case|casez)\s*\(", code)
        or "?" in code
        or CASE_ITEM.match(code)
        or CONTROL_TARGET.match(code)
    )


def match_paren(text, start):
    """Index of the parenthesis closing the one at start, or -1."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def right_hand_start(code):
    """Where the right-hand side of an assignment starts, or 0 for a condition."""
    found = re.search(r"(?<![<>=!])<?=(?!=)", code)
    return found.end() if found else 0


def sub_each(pattern, replacement, code, start=0):
    results = []
    for found in re.finditer(pattern, code):
        if found.start() < start:
            continue
        results.append(code[: found.start()] + found.expand(replacement) + code[found.end() :])
    return results


def invert_conditions(code):
    results = []
    for found in re.finditer(r"\bif\s*\(", code):
        open_index = found.end() - 1
        close_index = match_paren(code, open_index)
        if close_index < 0:
            continue
        condition = code[open_index + 1 : close_index]
        results.append(code[: open_index + 1] + f"!({condition})" + code[close_index:])
    return results


OPERAND = re.compile(r"[~!]*(\w+'[bdh]\w+|[\w.]+(\[[^\]]*\])*)")


def drop_terms(code, start):
    results = []
    for found in re.finditer(r" (\||&) ", code):
        if found.start() < start:
            continue
        rest = code[found.end() :]
        if rest.startswith("("):
            close_index = match_paren(rest, 0)
            if close_index < 0:
                continue
            length = close_index + 1
        else:
            operand = OPERAND.match(rest)
            if not operand:
                continue
            length = operand.end()
        results.append(code[: found.start()] + rest[length:])
    return results


def swap_registers(code, start, names):
    results = []
    for found in re.finditer(r"\b(\w+)_(reg|next)\b", code):
        if found.start() < start:
            continue
        other = "next" if found.group(2) == "reg" else "reg"
        if f"{found.group(1)}_{other}" not in names:
            continue
        results.append(code[: found.start()] + f"{found.group(1)}_{other}" + code[found.end() :])
    return results


def mutations(code, names):
    """All (operator, new code) pairs that apply to one line of code."""
    start = right_hand_start(code)
    condition_start = 0 if re.search(r"\b(if|case|casez)\s*\(", code) else start
    options = {
        "eq_to_ne": sub_each(r"(?<![=!<>])==(?!=)", "!=", code),
        "ne_to_eq": sub_each(r"!=(?!=)", "==", code),
        "and_to_or": sub_each(r"&&", "||", code),
        "or_to_and": sub_each(r"\|\|", "&&", code),
        "plus_one_to_minus": sub_each(r"\+ 1(?=\b|')", "- 1", code),
        "minus_one_to_plus": sub_each(r"- 1(?=\b|')", "+ 1", code),
        "lt_to_le": sub_each(r"(?<![<=])<(?![<=])", "<=", code, condition_start),
        "gt_to_ge": sub_each(r"(?<![>=\-])>(?![>=])", ">=", code, condition_start),
        "invert_condition": invert_conditions(code),
        "one_to_zero": sub_each(r"1'b1\b", "1'b0", code),
        "zero_to_one": sub_each(r"1'b0\b", "1'b1", code),
        "swap_reg_next": swap_registers(code, start, names),
        "drop_term": drop_terms(code, start),
    }
    pairs = []
    for operator, results in options.items():
        for result in results:
            if result != code:
                pairs.append((operator, result))
    return pairs


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if header != COLUMNS:
            sys.exit(f"{path}: the header must be: " + " ".join(COLUMNS))
        for line in handle:
            line = line.rstrip("\n")
            if line:
                fields = line.split("\t")
                fields += [""] * (len(COLUMNS) - len(fields))
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def names_in(path):
    with open(path, encoding="utf-8") as handle:
        return set(re.findall(r"\b\w+\b", handle.read()))


def changed_lines(path, revision):
    """Line numbers of the file that differ from the given revision."""
    diff = subprocess.run(
        ["git", "diff", "-U0", revision, "--", path], capture_output=True, text=True, check=True
    ).stdout
    if not diff:
        # a file that the revision lacks is new throughout
        known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{path}"], capture_output=True)
        return None if known.returncode else set()
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + length))
    return lines


def command_candidates(args):
    taken = {(row["file"], row["old"]) for row in read_table(args.table)}
    for pair in args.files:
        unit, path = pair.split("=", 1)
        names = names_in(path)
        changed = changed_lines(path, args.changed_since) if args.changed_since else None
        for number, text, code in logic_lines(path):
            if changed is not None and number not in changed:
                continue
            if (path, text) in taken or not mutations(code, names):
                continue
            kind = "control" if is_control(code) else "data"
            print(f"{kind}\t{unit}\t{path}\t{number}")


def read_candidates(path):
    with open(path, encoding="utf-8") as handle:
        return [line.rstrip("\n").split("\t") for line in handle if line.strip()]


def choose(pairs, used, key):
    """Take the operator least used so far, with a hash of the line breaking ties."""
    digest = int(hashlib.sha1(key.encode()).hexdigest(), 16)
    least = min(used[operator] for operator, _ in pairs)
    fewest = [pair for pair in pairs if used[pair[0]] == least]
    return fewest[digest % len(fewest)]


def command_append(args):
    rows = read_table(args.table)
    control = read_candidates(args.control)
    data = read_candidates(args.data)

    wanted_control = math.ceil(args.count / 2)
    take_control = min(wanted_control, len(control))
    take_data = min(args.count - take_control, len(data))
    if take_control < wanted_control and args.fill:
        # a file short of control lines is filled with data lines
        take_data = min(args.count - take_control, len(data))
        print(f"only {len(control)} control lines left, filled with data lines", file=sys.stderr)
    elif take_control < wanted_control:
        # keep at least half of the draw in control logic
        take_data = min(take_data, take_control)
        print(f"only {len(control)} control lines left", file=sys.stderr)
    elif take_data < args.count - take_control:
        take_control = min(len(control), args.count - take_data)
    chosen = control[:take_control] + data[:take_data]

    used = collections.Counter()
    for row in rows:
        code = row["old"].split("//", 1)[0]
        new_code = row["new"].split("//", 1)[0]
        names = names_in(row["file"]) if os.path.exists(row["file"]) else set()
        for operator, result in mutations(code, names):
            if result == new_code:
                used[operator] += 1
                break

    next_id = max([int(row["id"]) for row in rows if row["id"].isdigit()], default=0) + 1
    new_rows = []
    for kind, unit, path, number in chosen:
        with open(path, encoding="utf-8") as handle:
            text = handle.read().split("\n")[int(number) - 1]
        names = names_in(path)
        code = text.split("//", 1)[0]
        comment = text[len(code) :]
        pairs = mutations(code, names)
        operator, new_code = choose(pairs, used, f"{path}:{text}")
        used[operator] += 1
        new_rows.append([str(next_id), path, number, text, new_code + comment, unit, "", "new", ""])
        print(f"{next_id}\t{kind}\t{operator}\t{path}:{number}")
        next_id += 1

    write_header = not os.path.exists(args.table) or os.path.getsize(args.table) == 0
    with open(args.table, "a", encoding="utf-8") as handle:
        if write_header:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"added {len(new_rows)} rows ({take_control} control, {take_data} data) to {args.table}")


def command_apply(args):
    """Write the mutated line into a copy, or exit 3 if the line is gone."""
    row = next((row for row in read_table(args.table) if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"no row {args.id} in {args.table}")
    target = os.path.join(args.root, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1] == row["old"]):
        places = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
        if not places:
            print(f"line gone: {row['file']}:{row['line']}")
            sys.exit(3)
        number = min(places, key=lambda place: abs(place - int(row["line"])))
        print(f"line moved: {row['file']}:{row['line']} is now line {number}")
    lines[number - 1] = row["new"]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def command_rows(args):
    """Print id, test and unit of the enabled rows."""
    for row in read_table(args.table):
        if row["status"] == "enabled" and (not args.ids or row["id"] in args.ids):
            print(f"{row['id']}\t{row['test']}\t{row['unit']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    candidates = commands.add_parser("candidates", help="list the logic lines not yet drawn")
    candidates.add_argument("--table", required=True)
    candidates.add_argument("--changed-since", help="only lines changed since this git revision")
    candidates.add_argument("files", nargs="+", help="UNIT=FILE")
    candidates.set_defaults(run=command_candidates)

    append = commands.add_parser("append", help="mutate shuffled lines into new rows")
    append.add_argument("--table", required=True)
    append.add_argument("--count", type=int, required=True)
    append.add_argument("--control", required=True)
    append.add_argument("--data", required=True)
    append.add_argument("--fill", action="store_true", help="fill with data lines when control lines run out")
    append.set_defaults(run=command_append)

    apply = commands.add_parser("apply", help="apply one row to a copy of the tree")
    apply.add_argument("--table", required=True)
    apply.add_argument("--root", required=True)
    apply.add_argument("id")
    apply.set_defaults(run=command_apply)

    rows = commands.add_parser("rows", help="list the enabled rows")
    rows.add_argument("--table", required=True)
    rows.add_argument("ids", nargs="*")
    rows.set_defaults(run=command_rows)

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
