#!/usr/bin/env python3
"""Write row format and dequantization vectors with NumPy expectations."""

import argparse
import io
import os
import sys

import numpy as np

from gen_vectors import MODES, pick_mult, requantize

DEFAULT_OUT = "dv/tests/cases/numpy_format_vectors.txt"
INT8, INT4, INT8_RW, INT4_RW = range(4)
TERM_MIN = -(2**21)
TERM_MAX = 2**21 - 1
INT_MAX = 2**31 - 1
GUARD = 8
LARGEST = 0x7BFF
NAN = 0x7E00
INF = 0x7C00


# DEQUANTIZATION
# Written from the specification apart from the testbench's model: the FP16 value comes from
# NumPy's float16 and is scaled in float64, where every step is exact.
def is_finite(half):
    return bool(np.isfinite(np.array([half], dtype=np.uint16).view(np.float16)[0]))


def fixed_point(half, frac):
    value = float(np.array([half], dtype=np.uint16).view(np.float16)[0])
    scaled = abs(value) * 2.0 ** (frac + GUARD)
    magnitude = min(int(np.floor(scaled + 0.5)), INT_MAX)
    return -magnitude if value < 0 or (value == 0 and half & 0x8000) else magnitude


def round_guard(values):
    values = np.asarray(values, dtype=np.int64)
    magnitude = (np.abs(values) + 128) >> GUARD
    return np.where(values < 0, -magnitude, magnitude)


def clip_terms(values):
    clipped = np.clip(values, TERM_MIN, TERM_MAX)
    return clipped, clipped != values


def terms(q, scale, bias, mode, weight):
    """Terms and clamp flags of elements q under fixed-point scale and bias."""
    first, clamped = clip_terms(round_guard(np.asarray(q, dtype=np.int64) * scale + bias))
    if mode == MODES["weighted"]:
        second, clamped_again = clip_terms(first * np.int64(weight))
        return second, clamped | clamped_again
    return first, clamped


# ROW LAYOUT
def header_size(fmt):
    return {INT8_RW: 4, INT4_RW: 8}.get(fmt, 0)


def positions(fmt, beats):
    return 64 * beats * (2 if fmt in (INT4, INT4_RW) else 1)


def elements(fmt, row):
    """Signed value at every accumulator position of a row of bytes."""
    data = np.frombuffer(bytes(row), dtype=np.uint8)
    if fmt in (INT4, INT4_RW):
        nibbles = np.empty(2 * data.size, dtype=np.int64)
        nibbles[0::2] = data & 0xF
        nibbles[1::2] = data >> 4
        return np.where(nibbles >= 8, nibbles - 16, nibbles)
    return data.view(np.int8).astype(np.int64)


def header(row):
    return row[0] | row[1] << 8, row[2] | row[3] << 8


def row_terms(fmt, frac, mode, row, weight, count):
    """Terms at each position of one contribution, the clamped count, and the flag."""
    if row is None:
        return np.zeros(count, dtype=np.int64), 0, False
    q = elements(fmt, row)
    skip = header_size(fmt)
    out = np.zeros(count, dtype=np.int64)
    if fmt in (INT8, INT4):
        out[:] = q * weight if mode == MODES["weighted"] else q
        return out, 0, False
    scale_half, bias_half = header(row)
    if not (is_finite(scale_half) and is_finite(bias_half)):
        return out, 0, True
    values, clamped = terms(q[skip:], fixed_point(scale_half, frac), fixed_point(bias_half, frac),
                            mode, weight)
    out[skip:] = values
    return out, int(clamped.sum()), False


def pool_bag(fmt, frac, mode, rows, weights, beats, elems):
    """Accumulator, output lanes before requantization, clamps and the ROW_QPARAM flag."""
    count = positions(fmt, beats)
    acc = np.zeros(count, dtype=np.int64)
    clamps = 0
    flagged = False
    first = True
    for row, weight in zip(rows, weights):
        values, clamped, bad = row_terms(fmt, frac, mode, row, int(weight), count)
        clamps += clamped
        if bad:
            flagged = True
            continue
        if mode == MODES["max"]:
            acc = values if first else np.maximum(acc, values)
        else:
            acc = acc + values
        first = False
    capacity = count - header_size(fmt)
    limit = capacity if elems == 0 else elems
    lanes = np.zeros(count, dtype=np.int64)
    lanes[:limit] = acc[header_size(fmt):header_size(fmt) + limit]
    return acc, lanes, clamps, flagged


# HEADERS
def half_bits(rng, kind):
    sign = int(rng.integers(0, 2)) << 15
    mantissa = int(rng.integers(0, 1024))
    if kind == "range":
        return int(rng.integers(8, 16)) << 10 | mantissa
    if kind == "zero":
        return sign
    if kind == "negative":
        return 0x8000 | int(rng.integers(6, 18)) << 10 | mantissa
    if kind == "subnormal":
        return sign | max(mantissa, 1)
    if kind == "largest":
        return sign | LARGEST
    if kind == "nan":
        return sign | NAN | mantissa
    if kind == "inf":
        return INF
    if kind == "-inf":
        return 0x8000 | INF
    return sign | int(rng.integers(0, 31)) << 10 | mantissa


def make_row(rng, fmt, beats, scale_kind, bias_kind):
    row = bytearray(rng.integers(0, 256, size=64 * beats, dtype=np.uint8).tobytes())
    if fmt in (INT8_RW, INT4_RW):
        scale = half_bits(rng, scale_kind)
        bias = half_bits(rng, bias_kind)
        row[0:4] = bytes([scale & 0xFF, scale >> 8, bias & 0xFF, bias >> 8])
    return row


# VECTOR LINES
def write_fixed(out, half, frac):
    finite = is_finite(half)
    out.write(f"X {half:04x} {frac} {int(finite)} {fixed_point(half, frac) if finite else 0}\n")


def write_term(out, q, scale, bias, mode, weight):
    value, clamped = terms([q], scale, bias, mode, weight)
    out.write(f"T {q} {scale} {bias} {mode} {weight} {int(value[0])} {int(clamped[0])}\n")


def write_bag(out, rng, fmt, frac, mode, beats, count, elems, headers, zero_rows=True):
    rows = []
    for _ in range(count):
        if zero_rows and rng.integers(0, 8) == 0:
            rows.append(None)
        else:
            scale_kind, bias_kind = headers[int(rng.integers(0, len(headers)))]
            rows.append(make_row(rng, fmt, beats, scale_kind, bias_kind))
    weights = rng.integers(-128, 128, size=count).astype(np.int64)
    write_rows(out, rng, fmt, frac, mode, beats, elems, rows, weights)


def write_rows(out, rng, fmt, frac, mode, beats, elems, rows, weights):
    acc, lanes, clamps, flagged = pool_bag(fmt, frac, mode, rows, weights, beats, elems)
    mult = pick_mult(rng)
    shift = int(rng.integers(0, 32)) if rng.integers(0, 3) == 0 else int(rng.integers(0, 9))
    if flagged:
        out_values, saturated = np.zeros(lanes.size, dtype=np.int64), 0
    else:
        out_values, saturated = requantize(lanes, mode, mult, shift, len(rows))
    out.write(f"F {fmt} {frac} {mode} {mult} {shift} {len(rows)} {beats} {elems}\n")
    out.write("W " + " ".join(str(int(w)) for w in weights) + "\n")
    for row in rows:
        out.write("Z\n" if row is None else "B " + bytes(row).hex() + "\n")
    out.write("A " + " ".join(str(int(a)) for a in acc) + "\n")
    out.write("O " + " ".join(str(int(o)) for o in out_values) + "\n")
    out.write(f"C {saturated} {clamps} {int(flagged)}\n")


def edge_row(fmt, beats, scale, bias, values):
    """A row of one header whose first elements are given, the rest zero."""
    row = bytearray(64 * beats)
    row[0:4] = bytes([scale & 0xFF, scale >> 8, bias & 0xFF, bias >> 8])
    skip = header_size(fmt)
    for index, value in enumerate(values):
        position = skip + index
        if fmt == INT4_RW:
            nibble = value & 0xF
            row[position >> 1] |= nibble << (4 * (position & 1))
        else:
            row[position] = value & 0xFF
    return row


def half_of(value):
    return int(np.array([value], dtype=np.float16).view(np.uint16)[0])


def write_all(out, seed):
    rng = np.random.default_rng(seed)
    out.write(f"# Generated by dv/numpy/gen_format_vectors.py --seed {seed}; do not edit.\n")

    # FP16 TO FIXED POINT
    fracs = [0, 1, 7, 8, 12, 16, 23, 24]
    for frac in fracs:
        for exponent in range(32):
            for mantissa in (0, 1, 0x1FF, 0x200, 0x201, 0x3FF):
                for sign in (0, 0x8000):
                    write_fixed(out, sign | exponent << 10 | mantissa, frac)
    for half in (LARGEST, 0x8000 | LARGEST, 0x0001, 0x8001, 0x03FF, 0x0400, 0x3C00, 0xBC00):
        for frac in range(25):
            write_fixed(out, half, frac)
    for _ in range(1500):
        write_fixed(out, int(rng.integers(0, 65536)), int(rng.integers(0, 25)))

    # TERMS
    limit = 2**29
    edges = [
        (-1, 256, limit, 0, 1),        # 2^21 - 1 exactly
        (0, 256, limit, 0, 1),         # 2^21, clamped to 2^21 - 1
        (1, 256, limit, 0, 1),         # one beyond
        (0, 256, -limit, 0, 1),        # -2^21 exactly
        (-1, 256, -limit, 0, 1),       # -2^21 - 1, clamped
        (1, 256, -limit - 256, 0, 1),  # -2^21 again from the other side
        (0, 0, 128, 0, 1),             # tie at +0.5
        (0, 0, -128, 0, 1),            # tie at -0.5
        (3, 128, 0, 0, 1),             # tie at +1.5
        (-3, 128, 0, 0, 1),            # tie at -1.5
        (1, 0, 383, 0, 1),
        (-1, 0, -383, 0, 1),
        (0, 0, 2**23, 1, 64),          # weighted: 2^15 * 64 = 2^21, clamped
        (0, 0, -(2**23), 1, 64),       # weighted: -2^21 exactly
        (0, 0, 2**22, 1, -128),        # weighted: -2^21 exactly
        (0, 0, 2**22 + 256, 1, -128),  # weighted: one beyond, clamped
        (0, 0, 2**23 - 256, 1, 64),    # weighted: 2^21 - 64
        (127, INT_MAX, INT_MAX, 1, -128),
        (-128, INT_MAX, -INT_MAX, 1, -128),
        (-128, -INT_MAX, INT_MAX, 0, 1),
    ]
    for q, scale, bias, mode, weight in edges:
        write_term(out, q, scale, bias, mode, weight)
    for _ in range(2000):
        q = int(rng.integers(-128, 128)) if rng.integers(0, 2) else int(rng.integers(-8, 8))
        frac = int(rng.integers(0, 25))
        scale = fixed_point(half_bits(rng, "any"), frac)
        bias = fixed_point(half_bits(rng, "any"), frac)
        mode = int(rng.integers(0, 4))
        write_term(out, q, scale, bias, mode, int(rng.integers(-128, 128)))
    for _ in range(400):
        whole = int(rng.integers(-(2**22), 2**22))
        write_term(out, 0, 0, 256 * whole + 128, 0, 1)
        write_term(out, 0, 0, 256 * whole + 127, 1, int(rng.integers(-128, 128)))

    # WHOLE BAGS
    classes = ["range", "zero", "negative", "subnormal", "largest", "any"]
    finite = [(a, b) for a in classes for b in classes]
    nonfinite = [(k, "range") for k in ("nan", "inf", "-inf")]
    nonfinite += [("range", k) for k in ("nan", "inf", "-inf")]
    for fmt in range(4):
        for mode in MODES.values():
            for beats in (1, 2, 4) if fmt in (INT4, INT4_RW) else (1, 2, 8):
                capacity = positions(fmt, beats) - header_size(fmt)
                for elems in (0, 1, 63, 64, capacity - 1, capacity):
                    if elems > capacity:
                        continue
                    frac = int(rng.choice([0, 24, int(rng.integers(0, 25))]))
                    write_bag(out, rng, fmt, frac, mode, beats, int(rng.integers(1, 6)), elems,
                              finite)
            for frac in (0, 24):
                write_bag(out, rng, fmt, frac, mode, 1, 3, 0, finite)
            write_bag(out, rng, fmt, 10, mode, 1, 0, 0, finite)
            write_bag(out, rng, fmt, 8, mode, 2, 20, 0, finite)
            for kinds in nonfinite:
                write_bag(out, rng, fmt, 6, mode, 1, 3, 0, [kinds, ("range", "range")],
                          zero_rows=False)
    for fmt in (INT8_RW, INT4_RW):
        for mode in MODES.values():
            for _ in range(6):
                write_bag(out, rng, fmt, int(rng.integers(0, 25)), mode, int(rng.integers(1, 3)),
                          int(rng.integers(1, 12)), 0, finite)

    # CLAMPS AND TIES IN ROWS
    # At F = 10 a scale of 2^-10 gives S = 256 and a bias of +-2048 gives B = +-2^29.
    scale = half_of(2.0**-10)
    for fmt in (INT8_RW, INT4_RW):
        for mode in MODES.values():
            for bias in (half_of(2048.0), half_of(-2048.0)):
                rows = [edge_row(fmt, 1, scale, bias, [-1, 0, 1, 2, -2, 7, -8])]
                write_rows(out, rng, fmt, 10, mode, 1, 0, rows, np.array([1], dtype=np.int64))
            ties = [edge_row(fmt, 1, half_of(0.5), half_of(0.5), [1, -1, 3, -3, 0, 2, -2]),
                    edge_row(fmt, 1, half_of(0.5), half_of(-0.5), [1, -1, 3, -3, 0, 2, -2])]
            write_rows(out, rng, fmt, 0, mode, 1, 0, ties, np.array([1, -1], dtype=np.int64))
        weighted = [edge_row(fmt, 1, half_of(0.0), half_of(value), [0])
                    for value in (2.0**15, -(2.0**15), 2.0**14, 2.0**14 + 16.0, -(2.0**14))]
        write_rows(out, rng, fmt, 0, MODES["weighted"], 1, 0, weighted,
                   np.array([64, 64, -128, -128, 127], dtype=np.int64))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=20260)
    parser.add_argument("--out", default=DEFAULT_OUT)
    parser.add_argument("--check", action="store_true", help="fail if the file differs")
    args = parser.parse_args()
    text = io.StringIO()
    write_all(text, args.seed)
    if args.check:
        with open(args.out, encoding="ascii") as handle:
            if handle.read() != text.getvalue():
                sys.exit(f"{args.out} differs from what {os.path.basename(__file__)} writes")
        return
    with open(args.out, "w", encoding="ascii") as out:
        out.write(text.getvalue())


if __name__ == "__main__":
    main()
