#!/usr/bin/env python3
# Reference model self-checks

import argparse
import json
import os
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fsh_gen as gen  # noqa: E402
import fsh_model as fm  # noqa: E402
import fsh_onnx_check as onnx_check  # noqa: E402

QNAN = fm.bits_f32(np.uint32(fm.FP32_QNAN))
failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print(f"model: MISS {message}")


def section(title):
    print(f"model: {title}")


# Scalar forms written straight from the numerics table

def scalar_dot(x, y):
    products = [np.float32(a) * np.float32(b) for a, b in zip(x, y)]
    partial = products[0:4]
    for m in range(1, len(x) // 4):
        for r in range(4):
            partial[r] = np.float32(partial[r] + products[r + 4 * m])
    return np.float32(np.float32(partial[0] + partial[1]) + np.float32(partial[2] + partial[3]))


def scalar_pool(terms):
    acc = np.float32(terms[0])
    for term in terms[1:]:
        acc = np.float32(acc + np.float32(term))
    return acc


def scalar_fp16(bits):
    sign = -1.0 if bits >> 15 else 1.0
    exp = (bits >> 10) & 0x1F
    frac = bits & 0x3FF
    if exp == 0:
        return sign * frac * 2.0 ** -24
    if exp == 31:
        return sign * np.inf if frac == 0 else np.nan
    return sign * (1024 + frac) * 2.0 ** (exp - 25)


def same_bits(a, b):
    a = fm.f32_bits(fm.canonical_f32(a))
    b = fm.f32_bits(fm.canonical_f32(b))
    return np.array_equal(a, b)


def check_reciprocal():
    section("reciprocal r = fp32(1/L), exact rounding")
    rng = np.random.default_rng(11)
    lengths = list(range(1, 4097)) + [int(v) for v in rng.integers(4097, 1 << 32, 3000)] + [(1 << 32) - 1]
    double_rounding = 0
    for length in lengths:
        r = fm.reciprocal(length)
        exact = Fraction(1, length)
        error = abs(Fraction(float(r)) - exact)
        below = np.nextafter(r, np.float32(0))
        above = np.nextafter(r, np.float32(np.inf))
        for neighbour in (below, above):
            other = abs(Fraction(float(neighbour)) - exact)
            closer = other < error or (other == error and int(np.float32(neighbour).view(np.uint32)) & 1 == 0)
            check(not closer, f"reciprocal of {length} is not the nearest even FP32")
        if np.float32(1.0 / length) != r:
            double_rounding += 1
    print(f"model: {len(lengths)} reciprocals checked, {double_rounding} differ from fp32(double(1/L))")


def bitwise_bf16(values):
    bits = fm.f32_bits(values).astype(np.uint64)
    rounded = ((bits + 0x7FFF + ((bits >> 16) & 1)) >> 16).astype(np.uint16)
    rounded[np.isnan(values)] = fm.BF16_QNAN
    return rounded


def check_bf16_rounding():
    section("FP32 to BF16 rounding against a bitwise form")
    rng = np.random.default_rng(12)
    bits = rng.integers(0, 1 << 32, 200000, dtype=np.uint64).astype(np.uint32)
    ties = (rng.integers(0, 1 << 16, 20000, dtype=np.uint32) << 16) | 0x8000
    subnormal = rng.integers(0, 1 << 23, 20000, dtype=np.uint32)
    edges = np.array([0x7F7FFFFF, 0x7F7F8000, 0x7F7F7FFF, 0xFF7FFFFF, 0x007FFFFF, 0x00008000,
                      0x00018000, 0x7F800000, 0xFF800000, 0x7F800001, 0xFFC00001, 0x80000000], dtype=np.uint32)
    values = fm.bits_f32(np.concatenate([bits, ties, subnormal, edges]))
    check(np.array_equal(fm.f32_to_bf16_bits(values), bitwise_bf16(values)), "BF16 rounding differs from the bitwise form")
    nan = np.isnan(values)
    check(np.all(fm.f32_to_bf16_bits(values)[nan] == fm.BF16_QNAN), "BF16 NaN is not canonical")


def check_widening():
    section("FP16 and BF16 widening")
    bits = np.arange(1 << 16, dtype=np.uint32).astype(np.uint16)
    wide = np.frombuffer(bits.astype("<u2").tobytes(), dtype="<f2").astype(np.float32)
    expect = np.array([scalar_fp16(int(b)) for b in bits], dtype=np.float32)
    check(same_bits(wide, expect), "FP16 widening is not exact")
    bf = fm.bf16_bits_to_f32(bits)
    check(same_bits(bf, bits.view(ml_dtypes.bfloat16).astype(np.float32)), "BF16 widening differs from ml_dtypes")


def check_dequantization():
    section("INT8 and INT4 dequantization")
    rng = np.random.default_rng(13)
    for fmt, dim in ((fm.FMT_INT8, 32), (fm.FMT_INT4, 48)):
        for _ in range(50):
            top = 256 if fmt == fm.FMT_INT8 else 16
            quant = rng.integers(0, top, dim)
            scale = np.float32(rng.standard_normal() * 1e-3)
            bias = np.float32(rng.standard_normal())
            if fmt == fm.FMT_INT8:
                packed = bytes(int(q) for q in quant)
            else:
                packed = bytes(int(quant[2 * k]) | int(quant[2 * k + 1]) << 4 for k in range(dim // 2))
            row = packed + np.array([scale, bias], dtype="<f4").tobytes()
            got = fm.decode_row(row, fmt, dim)
            expect = np.array([np.float32(np.float32(scale * np.float32(q)) + bias) for q in quant], dtype=np.float32)
            check(same_bits(got, expect), f"dequantization of format {fmt}")


def check_pooling_order():
    section("pooling sum order")
    rng = np.random.default_rng(14)
    terms = [np.array([1e8, 1.0, 3.0e38], dtype=np.float32), np.array([1.0, 1e8, 3.0e38], dtype=np.float32),
             np.array([-1e8, -1e8, -3.0e38], dtype=np.float32)]
    got = fm.pool_bag(terms, fm.MODE_SUM, 3)
    check(same_bits(got, np.array([0.0, 0.0, np.inf], dtype=np.float32)), "pooling is not sequential")
    with np.errstate(all="ignore"):
        for _ in range(200):
            length = int(rng.integers(1, 70))
            data = (rng.standard_normal((length, 16)) * 10.0 ** rng.integers(-40, 38, (length, 16))).astype(np.float32)
            got = fm.pool_bag(list(data), fm.MODE_MEAN, length)
            expect = [np.float32(scalar_pool(list(data[:, k])) * fm.reciprocal(length)) for k in range(16)]
            check(same_bits(got, np.array(expect, dtype=np.float32)), "mean pooling differs from the scalar form")


def check_dot_order():
    section("dot product order and canonical NaN")
    rng = np.random.default_rng(15)
    with np.errstate(all="ignore"):
        for trial in range(300):
            dim = 16 * int(rng.integers(1, 17))
            scale = 10.0 ** rng.integers(-20, 20, (2, dim))
            x = fm.round_to_bf16((rng.standard_normal((2, dim)) * scale).astype(np.float32))
            if trial % 10 == 0:
                x[0, int(rng.integers(0, dim))] = np.inf
            if trial % 15 == 0:
                x[1, int(rng.integers(0, dim))] = -np.inf
            got = fm.dot_products(x[0:1], x[1:2])[0]
            check(same_bits(got, scalar_dot(x[0], x[1])), f"dot product differs at D {dim}")
    row = fm.interaction_row(np.array([[np.inf] * 16, [0.0] * 16], dtype=np.float32),
                             fm.Descriptor(0, 1, 1, 0, 16, 0, 0, 0))
    check(row[:4] == fm.FP32_QNAN.to_bytes(4, "little"), "inf times zero is not the canonical NaN")


def check_pair_positions():
    section("pair positions")
    for features in range(2, 65):
        first, second = np.triu_indices(features, 1)
        positions = [fm.pair_position(i, j, features) for i, j in zip(first, second)]
        check(positions == list(range(features * (features - 1) // 2)), f"pair positions at F {features}")


def run(case, build=fm.BUILDS["default"], seed=1):
    return gen.run_case(case, build, seed)


def table(fmt="fp32", rows=8, bags=None, **extra):
    spec = {"format": fmt, "rows": rows, "bags": bags if bags is not None else [[1, 2]]}
    spec.update(extra)
    return spec


def job(tables, **extra):
    spec = {"tag": 0x55, "batch": len(tables[0].get("bags", [[0]])), "dim": 16, "tables": tables}
    spec.update(extra)
    return spec


def completion(case, build=fm.BUILDS["default"]):
    return run(case, build)[1][0].completion


def expect_completion(name, got, code, sample=0, feature=0, poisoned=None, errors=None, tag=None):
    ok = got.code == code and got.sample_min == sample and got.feature == feature
    if poisoned is not None:
        ok = ok and got.poisoned == poisoned
    if errors is not None:
        ok = ok and got.errors == errors
    if tag is not None:
        ok = ok and got.tag == tag
    check(ok, f"{name}: got {got}")


def check_descriptor_rules():
    section("descriptor checks")
    base = [table()]
    cases = {
        "batch zero": {"desc": {"batch": 0}},
        "tables zero": {"desc": {"tables": 0}},
        "tables above F_MAX - 1": {"desc": {"tables": 64}},
        "dim not a multiple of 16": {"desc": {"dim": 24}},
        "dim above D_MAX": {"desc": {"dim": 272}},
        "mode 3": {"desc": {"flags": 3}},
        "flags bit 6": {"desc": {"flags": 0x40}},
        "dense address unaligned": {"desc": {"dense_addr": 0x1000_0020}},
        "out address at 2^48": {"desc": {"out_addr": 1 << 48}},
        "table address unaligned": {"desc": {"table_addr": 0x1000_0008}},
    }
    for name, extra in cases.items():
        got = completion({"jobs": [job(base, **extra)]})
        expect_completion(name, got, fm.ERR_DESC_INVALID, errors=2, tag=0x55, poisoned=0)
    entry_cases = {
        "format 7": {"format": 7},
        "table dim differs": {"dim": 32},
        "row base unaligned": {"base": 0x2000_0010},
        "index list at 2^48": {"index_addr": 1 << 48},
        "offset list unaligned": {"offset_addr": 0x2000_0004},
    }
    for name, entry in entry_cases.items():
        got = completion({"jobs": [job([table(), table(entry=entry)])]})
        expect_completion(name, got, fm.ERR_DESC_INVALID, errors=2, tag=0x55)
    got = completion({"jobs": [job([table(entry={"weight_addr": 0x44})])]})
    expect_completion("weight address ignored in sum mode", got, 0, errors=0)
    got = completion({"jobs": [job([table(entry={"weight_addr": 0x44})], mode="wsum")]})
    expect_completion("weight address checked in weighted mode", got, fm.ERR_DESC_INVALID)
    got = completion({"jobs": [job(base, errors=[{"kind": "desc"}])]})
    expect_completion("descriptor read error", got, fm.ERR_DESC, errors=1, tag=0)
    got = completion({"jobs": [job([table(), table()], errors=[{"kind": "table_array", "table": 2}])]})
    expect_completion("table array read error", got, fm.ERR_DESC, errors=1, tag=0x55)
    small = fm.BUILDS["small"]
    got = completion({"jobs": [job([table()] * 15)]}, small)
    expect_completion("F_MAX features in the small build", got, 0, errors=0)
    got = completion({"jobs": [job([table()] * 16)]}, small)
    expect_completion("F_MAX + 1 features in the small build", got, fm.ERR_DESC_INVALID)
    got = completion({"jobs": [job(base, dim=80)]}, small)
    expect_completion("D above D_MAX in the small build", got, fm.ERR_DESC_INVALID)
    builder, results = run({"jobs": [job(base, desc={"batch": 0})]})
    check(results[0].output_beats() == [], "a rejected job writes nothing")


def pooled_nan(result, sample, feature):
    return bool(np.all(np.isnan(result.pooled[sample, feature])))


def check_bag_rules():
    section("bag, index and read error rules")
    nan_bits = fm.FP32_QNAN.to_bytes(4, "little")

    # Offsets
    got = completion({"jobs": [job([table(bags=[[1], [2], [3]], offsets=[0, -1, 2, 3])])]})
    expect_completion("negative offset", got, fm.ERR_OFFSET, sample=0, feature=1, poisoned=2, errors=1 << 2)
    got = completion({"jobs": [job([table(bags=[[1], [2]], offsets=[0, 2, 1])])]})
    expect_completion("decreasing offsets", got, fm.ERR_OFFSET, sample=1, feature=1, poisoned=1)
    got = completion({"jobs": [job([table(bags=[[1], [2]], offsets=[0, 1, 1 << 32])], idx64=True)]})
    expect_completion("offset at 2^32", got, fm.ERR_OFFSET, sample=1, feature=1, poisoned=1)
    # A failed beat holds offsets 8 to 10, so bags 7 to 9 are poisoned
    spec = job([table(bags=[[1]] * 10)], idx64=True, errors=[{"kind": "offset", "table": 1, "entry": 9}])
    got = completion({"jobs": [spec]})
    expect_completion("offset read error", got, fm.ERR_RD, sample=7, feature=1, poisoned=3)

    # Indices
    builder, results = run({"jobs": [job([table(rows=8, bags=[[1, 8, 2]])])]})
    expect_completion("index equal to rows", results[0].completion, fm.ERR_IDX_RANGE, feature=1, poisoned=1)
    check(pooled_nan(results[0], 0, 1), "out-of-range bag is not NaN")
    check(results[0].out_rows[0][:4] == nan_bits, "pair with a poisoned bag is not the canonical NaN")
    got = completion({"jobs": [job([table(rows=8, bags=[[-1]])], idx64=True)]})
    expect_completion("negative index", got, fm.ERR_IDX_RANGE, feature=1)
    got = completion({"jobs": [job([table(rows=8, bags=[[7]])])]})
    expect_completion("last row in range", got, 0, errors=0)
    got = completion({"jobs": [job([table(rows=8, bags=[[1, 2, 3]])], errors=[{"kind": "index", "table": 1, "pos": 2}])]})
    expect_completion("index read error", got, fm.ERR_RD, feature=1, poisoned=1)
    got = completion({"jobs": [job([table(bags=[[1, 2]])], mode="wsum", errors=[{"kind": "weight", "table": 1, "pos": 1}])]})
    expect_completion("weight read error", got, fm.ERR_RD, feature=1)
    got = completion({"jobs": [job([table(bags=[[1, 2]])], errors=[{"kind": "weight", "table": 1, "pos": 1}])]})
    expect_completion("weights unread in sum mode", got, 0, errors=0)

    # Rows and dense vectors
    got = completion({"jobs": [job([table(bags=[[1, 2], [2, 3]])], errors=[{"kind": "row", "table": 1, "row": 2}])]})
    expect_completion("row read error in two bags", got, fm.ERR_RD, sample=0, feature=1, poisoned=2)
    got = completion({"jobs": [job([table(bags=[[1], [2]])], errors=[{"kind": "dense", "sample": 1}])]})
    expect_completion("dense read error", got, fm.ERR_RD, sample=1, feature=0, poisoned=1)

    # First error ordering and single count per bag
    tables = [table(rows=8, bags=[[1], [9]]), table(rows=8, bags=[[1, 9], [1]])]
    got = completion({"jobs": [job(tables, errors=[{"kind": "row", "table": 2, "row": 1}])]})
    expect_completion("lowest sample, feature, code", got, fm.ERR_IDX_RANGE, sample=0, feature=2, poisoned=3,
                      errors=(1 << 3) | (1 << 4))

    # Write errors
    got = completion({"jobs": [job([table(bags=[[1], [2], [3]])], errors=[{"kind": "write", "sample": 2}])]})
    expect_completion("write error alone", got, fm.ERR_WR, sample=2, feature=0, errors=1 << 6)
    got = completion({"jobs": [job([table(rows=8, bags=[[1], [8]])], errors=[{"kind": "write", "sample": 0}])]})
    expect_completion("write error behind another error", got, fm.ERR_IDX_RANGE, sample=1, feature=1,
                      errors=(1 << 3) | (1 << 6))


def check_layout_and_modes():
    section("modes, empty bags and output layout")

    # Small integers keep every sum exact, so plain integer arithmetic is the reference
    spec = job([table(rows=8, bags=[[1, 2, 3], []]), table(rows=8, bags=[[4], [5, 6]])],
               mode="mean", dense_first=True, values="int")
    builder, results = run({"jobs": [spec]})
    result = results[0]
    mem = builder.mem
    rows = {}
    for t, entry in enumerate(result.tables):
        for r in range(8):
            data, _ = mem.read(entry.base + r * fm.row_pitch(entry.fmt, 16), 64)
            rows[(t, r)] = np.frombuffer(data, dtype="<f4").astype(np.float64)
    for sample, bags in enumerate(([[1, 2, 3], [4]], [[], [5, 6]])):
        vectors = [result.dense_raw[sample].astype(np.float64)]
        for t, bag in enumerate(bags):
            vectors.append(np.mean([rows[(t, r)] for r in bag], axis=0) if bag else np.zeros(16))
        vectors = [fm.round_to_bf16(v.astype(np.float32)).astype(np.float64) for v in vectors]
        expect = list(vectors[0]) + [float(np.dot(vectors[i], vectors[j])) for i in range(3) for j in range(i + 1, 3)]
        got = np.frombuffer(result.out_rows[sample], dtype="<f4")
        check(len(result.out_rows[sample]) == 128, "dense-first FP32 pitch at F 3, D 16")
        check(np.allclose(got[:19], expect, rtol=2 ** -20), f"mean job sample {sample} differs from integer reference")
        check(np.all(got[19:] == 0), "padding is not zero")
    check(np.all(result.pooled[1, 1] == 0) and not np.signbit(result.pooled[1, 1]).any(), "empty mean bag is not +0.0")

    # BF16 output packing
    spec = job([table(bags=[[1]])] * 4, out_bf16=True)
    builder, results = run({"jobs": [spec]})
    row = results[0].out_rows[0]
    check(len(row) == 64 and row[20:] == bytes(44), "BF16 output of ten pairs and zero padding")

    # Weighted sum through the scalar forms
    spec = job([table(fmt="bf16", bags=[[3, 1, 3]])], mode="wsum")
    builder, results = run({"jobs": [spec]})
    result = results[0]
    bag = result.bags[0][1]
    entry = result.tables[0]
    terms = []
    for index, weight in zip(bag.indices, bag.weights):
        data, _ = builder.mem.read(entry.base + index * fm.row_pitch(entry.fmt, 16), 32)
        terms.append(np.float32(weight) * fm.bf16_bits_to_f32(np.frombuffer(data, dtype="<u2")))
    expect = fm.round_to_bf16(np.array([scalar_pool([t[k] for t in terms]) for k in range(16)], dtype=np.float32))
    check(same_bits(result.pooled[0, 1], expect), "weighted sum differs from the scalar form")


def check_generator(out_dir):
    section("generator files")
    case_dir = os.path.join(out_dir, "random_small")
    case = gen.random_case(3, fm.BUILDS["small"], 3, 4000)
    gen.generate(case, fm.BUILDS["small"], 3, case_dir)
    for name in ("mem.hex", "expect.hex"):
        with open(os.path.join(case_dir, name)) as f:
            lines = f.read().splitlines()
        check(lines and all(len(l.split()[0]) == 12 and len(l.split()[1]) == 128 for l in lines),
              f"{name} lines are not ADDR DATA")
    mem, build, ring_base, ring_size, num_jobs = onnx_check.load_case(case_dir)
    results = fm.Engine(mem, build).run_ring(ring_base, ring_size, num_jobs)
    with open(os.path.join(case_dir, "cq.txt")) as f:
        check([r.completion.line() for r in results] == f.read().splitlines(), "reloaded image gives other completions")


def check_directed_cases(out_dir):
    section("directed top-level cases against what each was written for")
    cases_dir = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
    names = sorted(n[:-5] for n in os.listdir(cases_dir) if n.endswith(".json"))
    check(names, "no directed case found")
    generated = 0
    for name in names:
        with open(os.path.join(cases_dir, name + ".json")) as f:
            case = json.load(f)
        for build_name in case.get("builds", sorted(fm.BUILDS)):
            try:
                gen.generate(case, fm.BUILDS[build_name], gen.parse_int(case.get("seed", 1)),
                             os.path.join(out_dir, "cases", build_name, name), build_name)
                generated += 1
            except gen.CaseError as err:
                check(False, f"case {name} on the {build_name} build: {err}")
    print(f"model: {generated} directed cases generated from {len(names)} files")


def check_onnx():
    section("onnxruntime cross-check")
    jobs = [
        job([table("fp32", 40, [[1, 2, 3], [], [5] * 9]), table("fp16", 30, [[4], [7, 8], [9, 1]])], dim=32),
        job([table("bf16", 20, [[1, 2], [3, 4, 5]]), table("int8", 20, [[6, 7, 8], [9]]),
             table("int4", 20, [[1], [2, 3, 4, 5]])], mode="mean", dim=64, dense_first=True),
        job([table("int8", 50, [list(range(30))]), table("fp32", 50, [[3, 3, 3]])], mode="wsum", dim=48,
            dense_bf16=True, out_bf16=True),
        job([table("fp32", 64, [[k % 64 for k in range(64)]])] * 17, dim=128, idx64=True),
    ]
    builder, results = run({"jobs": jobs}, seed=5)
    checked, misses = onnx_check.check_results(builder.mem, results)
    check(checked == len(jobs) and misses == 0, f"onnxruntime cross-check: {checked} jobs, {misses} misses")

    # The tolerance must still see a wrong pooled vector
    result = results[0]
    result.pooled[0, 1, 3] = fm.round_to_bf16(np.array([result.pooled[0, 1, 3] * 1.05 + 0.5], dtype=np.float32))[0]
    misses = onnx_check.check_job(builder.mem, result, log=lambda _: None)
    check(misses > 0, "onnxruntime cross-check misses a wrong pooled vector")


def main():
    parser = argparse.ArgumentParser(description="Reference model self-checks")
    parser.add_argument("--out", required=True, help="build folder")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    with np.errstate(over="ignore", invalid="ignore"):
        check_reciprocal()
        check_bf16_rounding()
        check_widening()
        check_dequantization()
        check_pooling_order()
        check_dot_order()
        check_pair_positions()
        check_descriptor_rules()
        check_bag_rules()
        check_layout_and_modes()
        check_generator(args.out)
        check_directed_cases(args.out)
        check_onnx()
    if failures:
        print(f"FAIL model: {len(failures)} checks missed")
        sys.exit(1)
    print("PASS model")


if __name__ == "__main__":
    main()
