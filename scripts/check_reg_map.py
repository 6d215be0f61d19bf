#!/usr/bin/env python3
"""Compare the specification's register map with the C header and the RTL defines."""

import argparse
import re
import sys

# Header prefixes whose name differs from the register's
FIELD_PREFIX = {"INT_STATUS": "INT", "INT_ENABLE": "INT"}

# Header names of the one unnamed field of a register
UNNAMED_FIELD = {
    "RING_BASE_LO": "ADDR",
    "RING_LOG2": "LOG2",
    "DOORBELL": "INDEX",
    "CONSUMER": "INDEX",
    "COAL_COUNT": "COUNT",
    "INT_ENABLE": "ALL",
}

# Fields kept in place, with a mask and no shift
NO_SHIFT = {"ADDR", "ALL"}

# Fields that span the whole register and need no header field
WHOLE_WORD = {"RING_BASE_HI", "COAL_TIMER", "WDOG_CYCLES"}

# Header and RTL names of a register's reset or fixed value
RESET_NAMES = {
    "ID": ("VD_ID_VALUE", "VD_ID_VALUE"),
    "VERSION": ("VD_VERSION_VALUE", "VD_VERSION_VALUE"),
    "COAL_COUNT": ("VD_COAL_COUNT_RESET", None),
    "WDOG_CYCLES": ("VD_WDOG_CYCLES_RESET", "VD_WDOG_DEFAULT"),
}

ACCESS = {"RO", "RW", "W1C", "RW, W1S"}


class Register:
    def __init__(self, offset, name, access, reset, fields):
        self.offset = offset
        self.name = name
        self.access = access
        self.reset = reset
        self.fields = fields


def fail(errors, text):
    errors.append(text)


def parse_int(text):
    text = text.strip().rstrip("u").rstrip("l").rstrip("L").rstrip("u")
    return int(text, 0)


def spec_table(path):
    """The rows of the list-table titled Register map, each a list of cell texts."""
    lines = open(path, encoding="utf-8").read().splitlines()
    start = None
    for number, line in enumerate(lines):
        if line.strip() == ".. list-table:: Register map":
            start = number
            break
    if start is None:
        raise SystemExit(f"{path}: no list-table titled Register map")

    rows = []
    cell = None
    for line in lines[start + 1:]:
        if line and not line.startswith(" "):
            break
        stripped = line.strip()
        if stripped.startswith(":"):
            continue
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
            cell = rows[-1]
        elif stripped.startswith("- ") and cell is not None:
            cell.append(stripped[2:])
        elif stripped == "-" and cell is not None:
            cell.append("")
        elif stripped and cell is not None:
            cell[-1] += " " + stripped
    return rows


def spec_registers(path, errors):
    rows = spec_table(path)
    header = rows.pop(0)
    if header != ["Offset", "Name", "Access", "Reset", "Fields and side effects"]:
        raise SystemExit(f"{path}: unexpected register map header {header}")

    registers = []
    for row in rows:
        if len(row) != 5:
            fail(errors, f"spec: register row with {len(row)} cells: {row}")
            continue
        offset_text, name_text, access, reset_text, text = row
        name = name_text.strip("`")
        if not re.fullmatch(r"0x[0-9A-F]{3}", offset_text):
            fail(errors, f"spec: {name}: offset {offset_text!r} is not parsed")
            continue
        if access not in ACCESS:
            fail(errors, f"spec: {name}: access {access!r} is not parsed")
        reset = parse_int(reset_text) if reset_text else None

        fields = []
        for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*(``(\w+)``|\w+)?", text):
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            field = match.group(4)
            if field is None and match.group(3) in ("major", "minor", "patch"):
                field = match.group(3).upper()
            fields.append((high, low, field))
        registers.append(Register(int(offset_text, 16), name, access, reset, fields))
    return registers


def c_defines(path):
    values = {}
    for line in open(path, encoding="utf-8"):
        match = re.match(r"#define\s+(VD_\w+)\s+(0x[0-9A-Fa-f]+u?l*|\d+u?l*)\b", line)
        if match:
            values[match.group(1)] = parse_int(match.group(2))
    return values


def verilog_defines(path):
    values = {}
    for line in open(path, encoding="utf-8"):
        match = re.match(r"`define\s+(VD_\w+)\s+(\d+)?'([hd])([0-9A-Fa-f_]+)", line)
        if match:
            digits = match.group(4).replace("_", "")
            values[match.group(1)] = int(digits, 16 if match.group(3) == "h" else 10)
    return values


def mask_of(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def check_header(registers, header, errors):
    spec_names = {register.name for register in registers}
    for name in header:
        match = re.fullmatch(r"VD_REG_(\w+)", name)
        if match and match.group(1) not in spec_names:
            fail(errors, f"header: {name} is not in the specification's register map")

    for register in registers:
        offset = header.get(f"VD_REG_{register.name}")
        if offset is None:
            fail(errors, f"header: VD_REG_{register.name} is missing")
        elif offset != register.offset:
            fail(errors, f"header: VD_REG_{register.name} is 0x{offset:03X}, "
                 f"the specification gives 0x{register.offset:03X}")

        if register.name in RESET_NAMES:
            macro = RESET_NAMES[register.name][0]
            if macro not in header:
                fail(errors, f"header: {macro} is missing")
            elif header[macro] != register.reset:
                fail(errors, f"header: {macro} is 0x{header[macro]:X}, "
                     f"the specification gives 0x{register.reset:X}")
        elif register.reset not in (None, 0):
            fail(errors, f"header: no reset value of {register.name} to compare")

        if register.name in WHOLE_WORD or not register.fields:
            continue
        prefix = "VD_" + FIELD_PREFIX.get(register.name, register.name)
        for high, low, field in register.fields:
            if high > 31:
                fail(errors, f"spec: {register.name} field [{high}:{low}] lies outside 32 bits")
                continue
            field = field or UNNAMED_FIELD.get(register.name)
            if field is None:
                fail(errors, f"spec: {register.name} field [{high}:{low}] has no name")
                continue
            mask = header.get(f"{prefix}_{field}_MASK")
            shift = header.get(f"{prefix}_{field}_SHIFT")
            if mask is None:
                fail(errors, f"header: {prefix}_{field}_MASK is missing")
            elif mask != mask_of(high, low):
                fail(errors, f"header: {prefix}_{field}_MASK is 0x{mask:08X}, "
                     f"the specification gives bits {high}:{low}")
            if shift is None and field not in NO_SHIFT:
                fail(errors, f"header: {prefix}_{field}_SHIFT is missing")
            elif shift is not None and shift != low:
                fail(errors, f"header: {prefix}_{field}_SHIFT is {shift}, "
                     f"the specification gives {low}")


def check_rtl(registers, rtl, errors):
    spec_names = {register.name for register in registers}
    for name in rtl:
        match = re.fullmatch(r"VD_REG_(\w+)", name)
        if match and match.group(1) != "ADDR_W" and match.group(1) not in spec_names:
            fail(errors, f"RTL: {name} is not in the specification's register map")

    for register in registers:
        offset = rtl.get(f"VD_REG_{register.name}")
        if offset is None:
            fail(errors, f"RTL: VD_REG_{register.name} is missing")
        elif offset != register.offset:
            fail(errors, f"RTL: VD_REG_{register.name} is 0x{offset:03X}, "
                 f"the specification gives 0x{register.offset:03X}")
        macro = RESET_NAMES.get(register.name, (None, None))[1]
        if macro is not None and rtl.get(macro) != register.reset:
            fail(errors, f"RTL: {macro} is {rtl.get(macro)}, "
                 f"the specification gives 0x{register.reset:X}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", default="doc/interface.rst")
    parser.add_argument("--header", default="include/vd_regs.h")
    parser.add_argument("--rtl", default="rtl/vd_defines.vh")
    args = parser.parse_args()

    errors = []
    registers = spec_registers(args.spec, errors)
    if len(registers) < 10:
        fail(errors, f"spec: only {len(registers)} registers parsed")
    check_header(registers, c_defines(args.header), errors)
    check_rtl(registers, verilog_defines(args.rtl), errors)

    for error in errors:
        print(error)
    fields = sum(len(register.fields) for register in registers)
    if errors:
        print(f"register map check failed: {len(errors)} mismatches")
        return 1
    print(f"register map check passed: {len(registers)} registers, {fields} fields")
    return 0


if __name__ == "__main__":
    sys.exit(main())
