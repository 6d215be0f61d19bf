#!/usr/bin/env python3
import argparse
import io
import os
import sys

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "numpy"))
from gen_vectors import rdiv, srdhm  # noqa: E402

DEFAULT_OUT = "dv/tests/cases/onnx_inter_vectors.txt"
MAX_WEIGHT_BYTES = 65536


# ONNX GRAPH
def build_session():
    """X (int8) times X^T and times W, both through MatMulInteger."""
    x = helper.make_tensor_value_info("X", TensorProto.INT8, ["rows", "depth"])
    xt = helper.make_tensor_value_info("XT", TensorProto.INT8, ["depth", "rows"])
    w = helper.make_tensor_value_info("W", TensorProto.INT8, ["depth", "cols"])
    gram = helper.make_tensor_value_info("G", TensorProto.INT32, ["rows", "rows"])
    proj = helper.make_tensor_value_info("Y", TensorProto.INT32, ["rows", "cols"])
    nodes = [
        helper.make_node("MatMulInteger", ["X", "XT"], ["G"]),
        helper.make_node("MatMulInteger", ["X", "W"], ["Y"]),
    ]
    graph = helper.make_graph(nodes, "interaction", [x, xt, w], [gram, proj])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    onnx.checker.check_model(model)
    return onnxruntime.InferenceSession(
        model.SerializeToString(), providers=["CPUExecutionProvider"]
    )


# OUTPUT LAYOUT
def triangle(gram, diag):
    rows = gram.shape[0]
    return [int(gram[i, j]) for i in range(rows) for j in range(i + 1 if diag else i)]


def padded(count):
    return 32 * ((count + 31) // 32)


def sample_image(case, gram, proj):
    rows = case["features"] + 1
    values = triangle(gram, case["diag"])
    tri_bytes = padded(len(values) * (4 if case["int32"] else 1))
    proj_bytes = padded(rows * case["cols"] * 4) if case["project"] else 0
    image = bytearray(32 + tri_bytes + proj_bytes)
    saturated = 0
    if not case["dense_err"]:
        if case["int32"]:
            tri = np.array(values, dtype=np.int32).tobytes()
        else:
            scaled = rdiv(srdhm(np.array(values, dtype=np.int64), case["mult"]), case["shift"])
            saturated = int(((scaled > 127) | (scaled < -128)).sum())
            tri = np.clip(scaled, -128, 127).astype(np.int8).tobytes()
        image[32 : 32 + len(tri)] = tri
        if case["project"] and not case["weight_err"]:
            flat = proj.astype(np.int32).reshape(-1).tobytes()
            image[32 + tri_bytes : 32 + tri_bytes + len(flat)] = flat
    status = (case["dense_err"] << 4) | ((case["project"] and case["weight_err"]) << 8)
    status |= saturated << 16
    image[0:4] = int(status).to_bytes(4, "little")
    return bytes(image)


# CASES
def make_case(rng, features, r0, project, cols, kind="random"):
    beats = [int(b) for b in rng.integers(1, r0 + 1, size=features)]
    beats[int(rng.integers(0, features))] = r0
    if kind == "low":
        beats = [r0] * features
    depth = 64 * r0
    dense = rng.integers(-128, 128, size=depth, dtype=np.int16).astype(np.int8)
    embeddings = [rng.integers(-128, 128, size=64 * b, dtype=np.int16).astype(np.int8) for b in beats]
    if kind == "low":
        dense[:] = -128
        for row in embeddings:
            row[:] = -128
    elif kind == "high":
        dense[:] = 127
    for row in embeddings:
        # bad bags enter as zero rows, saturated bags as rails
        pick = rng.integers(0, 8)
        if pick == 0:
            row[:] = 0
        elif pick == 1:
            row[:] = rng.choice([-128, 127], size=row.size)
    case = {
        "features": features,
        "r0": r0,
        "beats": beats,
        "diag": int(rng.integers(0, 2)),
        "int32": int(rng.integers(0, 2)),
        "project": int(project),
        "cols": int(cols) if project else 0,
        "dense_err": int(rng.integers(0, 10) == 0),
        "weight_err": int(project and rng.integers(0, 8) == 0),
        "dense": dense,
        "embeddings": embeddings,
    }
    if rng.integers(0, 6) == 0:
        case["mult"] = int(rng.integers(-(2**31), 2**31))
        case["shift"] = int(rng.integers(0, 32))
    else:
        case["mult"] = int(rng.integers(2**28, 2**31))
        case["shift"] = int(np.log2(depth)) + int(rng.integers(6, 13))
    if kind == "low":
        case["mult"], case["shift"] = 2**31 - 1, 0
    weights_shape = (depth, case["cols"] if project else 1)
    case["weights"] = rng.integers(-128, 128, size=weights_shape, dtype=np.int16).astype(np.int8)
    if kind == "low":
        case["weights"][:] = -128
    return case


def case_list(rng):
    cases = []
    # directed corners: F + 1 = 2 and 32, P = 1, 256, 16 and not a multiple of 8 or 16
    cases.append(make_case(rng, 1, 1, True, 1))
    cases.append(make_case(rng, 1, 8, True, 16))
    cases.append(make_case(rng, 31, 8, False, 0))
    cases.append(make_case(rng, 31, 2, True, 16))
    cases.append(make_case(rng, 31, 8, True, 3, kind="low"))
    cases.append(make_case(rng, 7, 1, True, 256))
    cases.append(make_case(rng, 26, 2, True, 16))
    cases.append(make_case(rng, 26, 2, False, 0, kind="high"))
    cases.append(make_case(rng, 15, 4, True, 17))
    cases.append(make_case(rng, 16, 3, True, 100))
    # random shapes
    for _ in range(50):
        features = int(rng.integers(1, 32))
        r0 = int(rng.integers(1, 9))
        project = bool(rng.integers(0, 2))
        cols = int(rng.integers(1, 41))
        cols = min(cols, MAX_WEIGHT_BYTES // (64 * r0))
        cases.append(make_case(rng, features, r0, project, cols))
    return cases


def hex_bytes(values):
    return np.asarray(values, dtype=np.int8).tobytes().hex()


def write_vectors(out, seed):
    rng = np.random.default_rng(seed)
    session = build_session()
    out.write(f"# Generated by dv/onnx/gen_inter_vectors.py --seed {seed}; do not edit.\n")
    for case in case_list(rng):
        rows = case["features"] + 1
        depth = 64 * case["r0"]
        x = np.zeros((rows, depth), dtype=np.int8)
        x[0] = case["dense"]
        for f, row in enumerate(case["embeddings"]):
            x[f + 1, : row.size] = row
        gram, proj = session.run(None, {"X": x, "XT": np.ascontiguousarray(x.T), "W": case["weights"]})
        image = sample_image(case, gram, proj)
        fields = [case[k] for k in ("features", "r0", "diag", "int32", "project", "cols")]
        fields += [case[k] for k in ("mult", "shift", "dense_err", "weight_err")]
        out.write("C " + " ".join(str(v) for v in fields) + "\n")
        out.write("B " + " ".join(str(b) for b in case["beats"]) + "\n")
        out.write("X " + hex_bytes(case["dense"]) + "\n")
        for row in case["embeddings"]:
            out.write("E " + hex_bytes(row) + "\n")
        if case["project"]:
            out.write("W " + hex_bytes(case["weights"].reshape(-1)) + "\n")
        out.write("O " + image.hex() + "\n")


def main():
    parser = argparse.ArgumentParser(
        description="Write interaction vectors whose Gram and projection come from "
        "onnxruntime's MatMulInteger."
    )
    parser.add_argument("--seed", type=int, default=20260)
    parser.add_argument("--out", default=DEFAULT_OUT)
    parser.add_argument("--check", action="store_true", help="fail if the file differs")
    args = parser.parse_args()

    text = io.StringIO()
    write_vectors(text, args.seed)
    if args.check:
        with open(args.out, encoding="ascii") as handle:
            if handle.read() != text.getvalue():
                print(f"{args.out} differs from its generator; run {sys.argv[0]}")
                return 1
        print(f"{args.out} matches its generator")
        return 0
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(text.getvalue())
    return 0


if __name__ == "__main__":
    sys.exit(main())
