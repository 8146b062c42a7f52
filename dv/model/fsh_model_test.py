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


def scalar_fp8(code, fmt):
    sign = -1.0 if code >> 7 else 1.0
    if fmt == fm.FMT_FP8_E4M3:
        exp = (code >> 3) & 0xF
        frac = code & 0x7
        if exp == 15 and frac == 7:
            return np.nan
        if exp == 0:
            return sign * frac * 2.0 ** -9
        return sign * (8 + frac) * 2.0 ** (exp - 10)
    exp = (code >> 2) & 0x1F
    frac = code & 0x3
    if exp == 31:
        return sign * np.inf if frac == 0 else np.nan
    if exp == 0:
        return sign * frac * 2.0 ** -16
    return sign * (4 + frac) * 2.0 ** (exp - 17)


def canonical_bits(values):
    """FP32 bits with every NaN written as 0x7FC00000, for expected values."""
    values = np.asarray(values, dtype=np.float32)
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = fm.FP32_QNAN
    return bits


def exact_bits(got, expect):
    """Bit-for-bit match, the model's NaNs taken as they are."""
    got = np.ascontiguousarray(got, dtype=np.float32).view(np.uint32)
    return np.array_equal(got, canonical_bits(expect))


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


FP8_NAMES = {fm.FMT_FP8_E4M3: "E4M3", fm.FMT_FP8_E5M2: "E5M2"}


def check_fp8_decoding():
    section("FP8 E4M3 and E5M2 widening against the encoding definitions")
    codes = np.arange(256, dtype=np.uint8)
    for fmt, name in FP8_NAMES.items():
        expect = np.array([scalar_fp8(int(c), fmt) for c in codes], dtype=np.float32)

        # Put every code at every element position of a D = 256 row
        for shift in range(256):
            row = np.roll(codes, shift)
            got = fm.decode_row(row.tobytes() + bytes([0xFF] * 16), fmt, 256)
            if not exact_bits(got, np.roll(expect, shift)):
                check(False, f"{name} widening differs with the codes rotated by {shift}")
                break

        # Read only the first D bytes at every shorter D
        for dim in range(16, 256, 16):
            got = fm.decode_row(codes.tobytes(), fmt, dim)
            check(exact_bits(got, expect[:dim]), f"{name} widening at D {dim}")

        # Check the landmarks of the encoding
        got = fm.f32_bits(fm.decode_row(codes.tobytes(), fmt, 256))
        nan_codes = [int(c) for c in codes if got[c] == fm.FP32_QNAN]
        if fmt == fm.FMT_FP8_E4M3:
            check(nan_codes == [0x7F, 0xFF], f"E4M3 NaN codes {nan_codes}")
            landmarks = {0x7E: 448.0, 0xFE: -448.0, 0x01: 2.0 ** -9, 0x07: 7 * 2.0 ** -9, 0x08: 2.0 ** -6,
                         0x38: 1.0, 0x80: -0.0}
        else:
            check(nan_codes == [0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF], f"E5M2 NaN codes {nan_codes}")
            landmarks = {0x7B: 57344.0, 0xFB: -57344.0, 0x7C: np.inf, 0xFC: -np.inf, 0x01: 2.0 ** -16,
                         0x03: 3 * 2.0 ** -16, 0x04: 2.0 ** -14, 0x3C: 1.0, 0x80: -0.0}
        for code, value in landmarks.items():
            want = int(np.float32(value).view(np.uint32))
            check(int(got[code]) == want, f"{name} code 0x{code:02x} gives 0x{int(got[code]):08x}, not 0x{want:08x}")
        print(f"model: {name}: 256 codes at 256 positions, {len(nan_codes)} NaN codes")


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
        "flags bit 7": {"desc": {"flags": 0x80}},
        "kind 5": {"desc": {"kind": 5}},
        "kind 255": {"desc": {"kind": 255}},
        "dense address unaligned": {"desc": {"dense_addr": 0x1000_0020}},
        "out address at 2^48": {"desc": {"out_addr": 1 << 48}},
        "table address unaligned": {"desc": {"table_addr": 0x1000_0008}},
    }
    for name, extra in cases.items():
        got = completion({"jobs": [job(base, **extra)]})
        expect_completion(name, got, fm.ERR_DESC_INVALID, errors=2, tag=0x55, poisoned=0)
    entry_cases = {
        "format 7": {"format": 7},
        "format 255": {"format": 255},
        "table dim differs": {"dim": 32},
        "row base unaligned": {"base": 0x2000_0010},
        "index list at 2^48": {"index_addr": 1 << 48},
        "offset list unaligned": {"offset_addr": 0x2000_0004},
    }
    for name, entry in entry_cases.items():
        got = completion({"jobs": [job([table(), table(entry=entry)])]})
        expect_completion(name, got, fm.ERR_DESC_INVALID, errors=2, tag=0x55)
    got = completion({"jobs": [job(base, desc={"flags": 0x40})]})
    expect_completion("flags bit 6 accepted", got, 0, errors=0)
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


# Jobs laid out by hand, for rows whose every byte matters

def spec_row_bytes(fmt, dim):
    return {fm.FMT_FP32: 4 * dim, fm.FMT_FP16: 2 * dim, fm.FMT_BF16: 2 * dim, fm.FMT_INT8: dim + 8,
            fm.FMT_INT4: dim // 2 + 8, fm.FMT_FP8_E4M3: dim, fm.FMT_FP8_E5M2: dim}[fmt]


def spec_pitch(fmt, dim):
    return fm.round_up(spec_row_bytes(fmt, dim), 16)


class JobImage:
    def __init__(self, dim, mode=fm.MODE_SUM, flags=0):
        self.mem = fm.Memory()
        self.dim = dim
        self.flags = mode | flags
        self.next = 0x10_0000
        self.entries = []
        self.batch = 0

    def alloc(self, size):
        # Leave an unmapped page after every area, so an over-long read fails
        addr = self.next
        self.next = fm.round_up(addr + max(size, 1), 4096) + 4096
        return addr

    def put(self, data, addr=None):
        addr = self.alloc(len(data)) if addr is None else addr
        self.mem.map_region(addr, len(data))
        self.mem.write(addr, data)
        return addr

    def add_table(self, fmt, rows, bags, weights=None, base=None):
        pitch = spec_pitch(fmt, self.dim)
        base = self.put(b"".join(bytes(r).ljust(pitch, b"\0") for r in rows), base)
        width = 8 if self.flags & fm.FLAG_IDX64 else 4
        offsets = [0]
        for bag in bags:
            offsets.append(offsets[-1] + len(bag))
        offset_addr = self.put(b"".join(o.to_bytes(width, "little") for o in offsets))
        index_addr = self.put(b"".join(int(i).to_bytes(width, "little") for bag in bags for i in bag))
        weight_addr = 0
        if self.flags & 3 == fm.MODE_WSUM:
            weights = weights if weights is not None else [[1.0] * len(bag) for bag in bags]
            weight_addr = self.put(np.array([w for bag in weights for w in bag], dtype="<f4").tobytes())
        self.entries.append(fm.TableEntry(base, len(rows), fmt, self.dim, index_addr, offset_addr, weight_addr))
        self.batch = len(bags)

    def run(self, dense=None):
        if dense is None:
            dense = np.ones((self.batch, self.dim), dtype=np.float32)
        if self.flags & fm.FLAG_DENSE_BF16:
            dense_bytes = fm.f32_to_bf16_bits(dense).astype("<u2").tobytes()
        else:
            dense_bytes = np.asarray(dense, dtype="<f4").tobytes()
        dense_addr = self.put(dense_bytes)
        table_addr = self.put(b"".join(fm.pack_table_entry(e) for e in self.entries))
        pitch = fm.output_pitch(len(self.entries) + 1, self.dim, bool(self.flags & fm.FLAG_DENSE_FIRST),
                                bool(self.flags & fm.FLAG_OUT_BF16))
        out_addr = self.alloc(self.batch * pitch)
        desc = fm.Descriptor(tag=0x77, batch=self.batch, tables=len(self.entries), flags=self.flags, dim=self.dim,
                             dense_addr=dense_addr, out_addr=out_addr, table_addr=table_addr)
        desc_addr = self.put(fm.pack_descriptor(desc))
        return fm.Engine(self.mem, fm.BUILDS["default"]).run_job(desc_addr)


FP8_FINITE = {
    fm.FMT_FP8_E4M3: np.array([c for c in range(256) if c & 0x7F != 0x7F], dtype=np.uint8),
    fm.FMT_FP8_E5M2: np.array([c for c in range(256) if c & 0x7C != 0x7C], dtype=np.uint8),
}


def random_row(rng, fmt, dim):
    """Row bytes of finite random values."""
    if fmt == fm.FMT_FP32:
        return rng.standard_normal(dim).astype("<f4").tobytes()
    if fmt == fm.FMT_FP16:
        return rng.standard_normal(dim).astype("<f2").tobytes()
    if fmt == fm.FMT_BF16:
        return rng.standard_normal(dim).astype(np.float32).astype(ml_dtypes.bfloat16).view("<u2").tobytes()
    if fmt in FP8_FINITE:
        return rng.choice(FP8_FINITE[fmt], dim).tobytes()
    if fmt == fm.FMT_INT8:
        quant = rng.integers(0, 256, dim, dtype=np.uint8).tobytes()
    else:
        packed = rng.integers(0, 16, dim, dtype=np.uint8)
        quant = (packed[0::2] | (packed[1::2] << 4)).astype(np.uint8).tobytes()
    return quant + np.array([rng.standard_normal() * 0.05, rng.standard_normal()], dtype="<f4").tobytes()


def scalar_row(data, fmt, dim):
    """Row values written straight from the format definitions."""
    if fmt == fm.FMT_FP32:
        return [np.float32(v) for v in np.frombuffer(data[:4 * dim], dtype="<f4")]
    if fmt == fm.FMT_FP16:
        return [np.float32(scalar_fp16(int(b))) for b in np.frombuffer(data[:2 * dim], dtype="<u2")]
    if fmt == fm.FMT_BF16:
        return [np.uint32(int(b) << 16).view(np.float32) for b in np.frombuffer(data[:2 * dim], dtype="<u2")]
    if fmt in FP8_NAMES:
        return [np.float32(scalar_fp8(int(c), fmt)) for c in data[:dim]]
    if fmt == fm.FMT_INT8:
        quant = list(data[:dim])
        tail = data[dim:dim + 8]
    else:
        quant = [q for byte in data[:dim // 2] for q in (byte & 0xF, byte >> 4)]
        tail = data[dim // 2:dim // 2 + 8]
    scale, bias = np.frombuffer(tail, dtype="<f4")
    return [np.float32(np.float32(scale * np.float32(q)) + bias) for q in quant]


def scalar_bag(mem, entry, bag, weights, mode, dim):
    """Pooled FP32 vector of one bag from the numerics table, before BF16 rounding."""
    if not bag:
        return np.zeros(dim, dtype=np.float32)
    pitch = spec_pitch(entry.fmt, dim)
    terms = []
    for k, index in enumerate(bag):
        data, _ = mem.read(entry.base + index * pitch, spec_row_bytes(entry.fmt, dim))
        row = scalar_row(data, entry.fmt, dim)
        if mode == fm.MODE_WSUM:
            row = [np.float32(np.float32(weights[k]) * v) for v in row]
        terms.append(row)
    acc = np.array([scalar_pool([t[e] for t in terms]) for e in range(dim)], dtype=np.float32)
    if mode == fm.MODE_MEAN:
        acc = (acc * fm.reciprocal(len(bag))).astype(np.float32)
    return acc


def bf16_value(values):
    return (bitwise_bf16(np.asarray(values, dtype=np.float32)).astype(np.uint32) << 16).view(np.float32)


def output_values(result, sample):
    if result.desc.out_bf16:
        bits = np.frombuffer(result.out_rows[sample], dtype="<u2").astype(np.uint32) << 16
        return bits.view(np.float32)
    return np.frombuffer(result.out_rows[sample], dtype="<f4")


def check_seven_formats():
    section("one job of all seven formats, against the scalar forms")
    rng = np.random.default_rng(21)
    formats = [fm.FMT_FP32, fm.FMT_FP16, fm.FMT_BF16, fm.FMT_INT8, fm.FMT_INT4, fm.FMT_FP8_E4M3, fm.FMT_FP8_E5M2]
    variants = [
        ("sum", fm.MODE_SUM, fm.FLAG_IDX64, 64),
        ("mean", fm.MODE_MEAN, fm.FLAG_DENSE_FIRST | fm.FLAG_OUT_BF16, 48),
        ("wsum", fm.MODE_WSUM, fm.FLAG_DENSE_BF16 | fm.FLAG_IDX64, 128),
    ]
    jobs = []
    for name, mode, flags, dim in variants:
        image = JobImage(dim, mode, flags)
        batch = 3
        bag_sets = []
        for fmt in formats:
            rows = int(rng.integers(4, 20))
            bags = [[int(i) for i in rng.integers(0, rows, int(rng.integers(1, 9)))] for _ in range(batch)]
            bags[int(rng.integers(0, batch))] = []
            weights = [[float(w) for w in rng.standard_normal(len(bag)).astype(np.float32)] for bag in bags]
            image.add_table(fmt, [random_row(rng, fmt, dim) for _ in range(rows)], bags, weights)
            bag_sets.append((bags, weights))
        dense = rng.standard_normal((batch, dim)).astype(np.float32)
        result = image.run(dense)
        jobs.append((image, result))
        check(result.completion.code == 0 and result.completion.errors == 0,
              f"seven-format {name} job completes with {result.completion}")
        if result.rejected:
            continue

        mismatched = 0
        for sample in range(batch):
            dense_value = dense[sample]
            if flags & fm.FLAG_DENSE_BF16:
                dense_value = bf16_value(dense_value)
            vectors = [bf16_value(dense_value)]
            for entry, (bags, weights) in zip(result.tables, bag_sets):
                vectors.append(bf16_value(scalar_bag(image.mem, entry, bags[sample], weights[sample], mode, dim)))
            vectors = np.array(vectors, dtype=np.float32)
            if not exact_bits(result.pooled[sample], vectors):
                mismatched += 1
            pairs = [scalar_dot(vectors[i], vectors[j]) for i in range(8) for j in range(i + 1, 8)]
            expect = np.array((list(vectors[0]) if flags & fm.FLAG_DENSE_FIRST else []) + pairs, dtype=np.float32)
            if flags & fm.FLAG_OUT_BF16:
                expect = bf16_value(expect)
            got = output_values(result, sample)
            if not (exact_bits(got[:len(expect)], expect) and not np.any(got[len(expect):])):
                mismatched += 1
        check(mismatched == 0, f"seven-format {name} job: {mismatched} pooled or output rows differ")
        print(f"model: seven formats, {name}, D {dim}: {'match' if mismatched == 0 else 'differs'}")
    return jobs


def check_fp8_row_size():
    section("FP8 rows that end at a 4 KB boundary")
    rng = np.random.default_rng(22)
    for fmt, name in FP8_NAMES.items():
        for dim in range(16, 257, 16):
            # End the last row exactly at 0x11000, below a DECERR beat, from a 64-byte aligned base
            count = 4096 // dim
            while count * dim % fm.BEAT_BYTES:
                count -= 1
            image = JobImage(dim)
            rows = [random_row(rng, fmt, dim) for _ in range(count)]
            image.add_table(fmt, rows, [[count - 1, 0, count - 1]], base=0x11000 - count * dim)
            image.mem.rd_err[0x11000] = fm.RESP_DECERR
            result = image.run()
            expect = bf16_value(scalar_bag(image.mem, result.tables[0], [count - 1, 0, count - 1], None,
                                           fm.MODE_SUM, dim))
            ok = result.completion.code == 0 and exact_bits(result.pooled[0, 1], expect)
            check(ok, f"{name} D {dim}: last row below a 4 KB boundary gives {result.completion}")
        check(fm.row_bytes(fmt, 64) == 64 and fm.row_pitch(fmt, 128) == 128, f"{name} row size is not D")


def check_fp8_nan():
    section("FP8 NaN and infinity cases, bit for bit")
    qnan = fm.FP32_QNAN
    inf = np.float32(np.inf)
    int8_row = bytes(15) + bytes([1]) + np.array([np.inf, -np.inf], dtype="<f4").tobytes()

    # Check each step on its own
    steps = {
        "weight 0 x inf": fm.weighted_term(0.0, np.array([inf, -inf], dtype=np.float32)),
        "sum of inf and -inf": fm.pool_bag([np.array([inf]), np.array([-inf])], fm.MODE_SUM, 2),
        "mean of inf and -inf": fm.pool_bag([np.array([-inf]), np.array([inf])], fm.MODE_MEAN, 2),
        "product 0 x inf": fm.dot_products(np.array([[inf, 0, 0, 0]], dtype=np.float32),
                                           np.zeros((1, 4), dtype=np.float32)),
        "partial sum of inf and -inf": fm.dot_products(np.array([[inf, 0, 0, 0, inf, 0, 0, 0]], dtype=np.float32),
                                                       np.array([[1, 0, 0, 0, -1, 0, 0, 0]], dtype=np.float32)),
        "FP16 0xFE00": fm.decode_row(bytes([0x00, 0xFE]), fm.FMT_FP16, 1),
        "BF16 0xFFC1": fm.decode_row(bytes([0xC1, 0xFF]), fm.FMT_BF16, 1),
        "FP32 0xFFA00001": fm.decode_row(bytes([0x01, 0x00, 0xA0, 0xFF]), fm.FMT_FP32, 1),
        "INT8 scale inf, bias -inf": fm.decode_row(int8_row, fm.FMT_INT8, 16),
        "E4M3 0xFF": fm.decode_row(bytes([0xFF]), fm.FMT_FP8_E4M3, 1),
        "E5M2 0xFD": fm.decode_row(bytes([0xFD]), fm.FMT_FP8_E5M2, 1),
    }
    for name, got in steps.items():
        bits = fm.f32_bits(got)
        check(np.all(bits[np.isnan(got)] == qnan) and np.isnan(got).any(),
              f"{name} gives {[hex(int(b)) for b in bits]}, not only 0x{qnan:08x}")

    # Run whole jobs and check the element, the pairs and both output formats
    dim = 16
    cases = [
        ("E4M3 0xFF", fm.FMT_FP8_E4M3, {0: 0xFF}, [[0]], None, qnan),
        ("E5M2 0xFD", fm.FMT_FP8_E5M2, {0: 0xFD}, [[0]], None, qnan),
        ("E5M2 +inf and -inf", fm.FMT_FP8_E5M2, {0: 0x7C, 1: 0xFC}, [[0, 1]], None, qnan),
        ("E5M2 weight 0 on +inf", fm.FMT_FP8_E5M2, {0: 0x7C}, [[0, 2]], [[0.0, 1.0]], qnan),
        ("E5M2 +inf stays infinite", fm.FMT_FP8_E5M2, {0: 0x7C}, [[0, 2]], [[3.0, 1.0]], 0x7F800000),
        ("E5M2 -inf stays infinite", fm.FMT_FP8_E5M2, {0: 0xFC}, [[2, 0]], [[1.0, 0.5]], 0xFF800000),
    ]
    position = 5
    for name, fmt, specials, bags, weights, want in cases:
        modes = [fm.MODE_WSUM] if weights else [fm.MODE_SUM, fm.MODE_MEAN, fm.MODE_WSUM]
        for mode in modes:
            for flags in (0, fm.FLAG_OUT_BF16):
                image = JobImage(dim, mode, flags)
                rows = [bytes([0x38] * dim) for _ in range(3)]
                for row, code in specials.items():
                    data = bytearray(rows[row])
                    data[position] = code
                    rows[row] = bytes(data)
                image.add_table(fmt, rows, bags, weights)
                image.add_table(fm.FMT_FP32, [np.ones(dim, dtype="<f4").tobytes()], [[0]])
                result = image.run()
                pooled = fm.f32_bits(result.pooled[0, 1])
                label = f"{name}, mode {mode}, {'BF16' if flags else 'FP32'} output"
                check(result.completion.code == 0, f"{label}: {result.completion}")
                check(int(pooled[position]) == want, f"{label}: pooled element is 0x{int(pooled[position]):08x}")
                check(np.all(np.isfinite(np.delete(result.pooled[0, 1], position))), f"{label}: other elements")
                # Check pairs (0, 1) and (1, 2), which meet the element, and pair (0, 2), which does not
                if flags:
                    out = np.frombuffer(result.out_rows[0], dtype="<u2")
                    pair_want = want >> 16
                else:
                    out = np.frombuffer(result.out_rows[0], dtype="<u4")
                    pair_want = want
                ok = int(out[0]) == pair_want and int(out[2]) == pair_want and np.isfinite(output_values(result, 0)[1])
                check(ok, f"{label}: pairs give {[hex(int(v)) for v in out[:3]]}")


# Hot-row cache

def slow_set(addr, sets):
    """Set bit k is the XOR of every address bit A[i] with i mod log2(sets) = k."""
    width = sets.bit_length() - 1
    bits = addr >> 4
    folded = 0
    for i in range(44):
        folded ^= ((bits >> i) & 1) << (i % width)
    return folded


def hot_engine(case, build=fm.BUILDS["default"], seed=1, build_name="default"):
    builder, results = gen.run_case(case, build, seed, build_name)
    return builder, results, builder.engine.hot


def pin_job(entries, **extra):
    spec = {"kind": "pin", "tag": 0x77, "entries": entries}
    spec.update(extra)
    return spec


def row(job, table, index):
    return {"job": job, "table": table, "row": index}


def way_rows(hot, addr):
    """(state, address) of every way of the set of an address."""
    return [(way.state, fm.unpack_hot_tag(way.tag)[0]) for way in hot.ways[fm.hot_set(addr, hot.build.hot_sets)]]


def check_hot_set_fold():
    section("hot-row cache set fold")
    rng = np.random.default_rng(31)
    addrs = [int(a) * 16 for a in rng.integers(0, 1 << 44, 4000, dtype=np.uint64)] + [0, (1 << 48) - 16]
    for sets in (16, 32, 64, 128, 256):
        misses = [a for a in addrs if fm.hot_set(a, sets) != slow_set(a, sets)]
        check(not misses, f"set fold of {sets} sets differs at 0x{misses[0]:x}" if misses else "")
    for addr in addrs[:500]:
        bits = addr >> 4
        slices = [(bits >> shift) & 0xFF for shift in (0, 8, 16, 24, 32)] + [(bits >> 40) & 0xF]
        want = 0
        for value in slices:
            want ^= value
        check(fm.hot_set(addr, 256) == want, f"256-set fold of 0x{addr:x} differs from the slices of bits 11:4 to 47:44")
    print(f"model: {len(addrs)} addresses folded for 16 to 256 sets")


def check_hot_tag():
    section("hot-row cache tag entry")
    rng = np.random.default_rng(32)
    for _ in range(500):
        addr = int(rng.integers(0, 1 << 44)) * 16
        fmt = int(rng.integers(0, 7))
        dim = 16 * int(rng.integers(1, 17))
        beat = int(rng.integers(0, 1024))
        bits = fm.pack_hot_tag(addr, fmt, dim, beat)
        ok = fm.unpack_hot_tag(bits) == (addr, fmt, dim, beat) and fm.hot_tag_good(bits) and bits >> 62 == 0
        ok = ok and bits & ((1 << 44) - 1) == addr >> 4 and (bits >> 44) & 7 == fmt and (bits >> 47) & 15 == dim // 16 - 1
        ok = ok and (bits >> 51) & 0x3FF == beat and bin(bits).count("1") % 2 == 0
        check(ok, f"tag of 0x{addr:x} format {fmt} D {dim} beat {beat}")
        flip = int(rng.integers(0, 62))
        check(not fm.hot_tag_good(bits ^ (1 << flip)), "one flipped tag bit passes parity")
        check(fm.hot_tag_good(bits ^ (1 << flip) ^ (1 << ((flip + 1) % 62))), "two flipped tag bits fail parity")


def check_hot_pin_rules():
    section("hot-row cache pin and unpin rules")
    fp8 = {"format": "fp8_e4m3", "rows": 4096, "bags": [[0]]}
    gather = {"tag": 0x88, "batch": 1, "dim": 16, "hot": True, "tables": [fp8, {"format": "int8", "rows": 16, "bags": [[0]]}]}

    def same(skip, ref=0):
        return {"same_set_as": row(1, 1, ref), "skip": skip}

    # Way choice: the lowest way that is neither valid nor taken
    ways = fm.BUILDS["default"].hot_ways
    case = {"jobs": [pin_job([row(1, 1, 0)] + [row(1, 1, same(k)) for k in range(ways - 1)]), gather,
                     {"kind": "unpin", "tag": 1, "entries": [row(1, 1, same(0))]}, gather,
                     pin_job([row(1, 1, same(ways - 1))]), gather]}
    builder, results, hot = hot_engine(case)
    addr = builder.jobs[4]["entries"][0][0]
    states = way_rows(hot, addr)
    check(states[1] == (fm.WAY_VALID, addr), f"a pin after an unpin takes the freed way 1: {states}")
    check(all(state == fm.WAY_VALID for state, _ in states), "the set is not full again")

    # Duplicates adjacent and far apart, and a failed first copy
    entries = [row(1, 1, 0), row(1, 1, 0), row(1, 1, 1), row(1, 2, 0), row(1, 1, 1), row(1, 1, 4), row(1, 1, 4)]
    case = {"jobs": [pin_job(entries, row_errors=[{"entry": 5}]), gather]}
    builder, results, hot = hot_engine(case)
    outcomes = results[0].outcomes
    check(outcomes == [0, None, 0, 0, None, fm.ERR_RD, None], f"duplicate and failed-copy outcomes {outcomes}")
    c = results[0].completion
    check((c.errors, c.code, c.sample_min, c.feature, c.poisoned) == (0x10, fm.ERR_RD, 5, 0, 1),
          f"completion of a pin job with one failed entry {c}")
    check(hot.entries == 3 and hot.fill == 8, f"entries {hot.entries} and fill {hot.fill} after a failed copy")
    failed_addr = builder.jobs[0]["entries"][5][0]
    check(all(a != failed_addr or s != fm.WAY_VALID for s, a in way_rows(hot, failed_addr)),
          "a failed row is left pinned")

    # The failed way stays taken until the job ends, then serves the next job
    case = {"jobs": [pin_job([row(1, 1, 0), row(1, 1, same(0)), row(1, 1, same(1))], row_errors=[{"entry": 1}]),
                     gather, pin_job([row(1, 1, same(2))]), gather]}
    builder, results, hot = hot_engine(case)
    third = builder.jobs[0]["entries"][2][0]
    fourth = builder.jobs[2]["entries"][0][0]
    states = way_rows(hot, third)
    check(results[0].outcomes == [0, fm.ERR_RD, 0], f"failed way outcomes {results[0].outcomes}")
    check(states[2] == (fm.WAY_VALID, third) and states[1] == (fm.WAY_VALID, fourth),
          f"the later entry skips the failed way, and the next job takes it: {states}")

    # A full set
    case = {"jobs": [pin_job([row(1, 1, 0)] + [row(1, 1, same(k)) for k in range(ways)] + [row(1, 1, 1)]), gather]}
    builder, results, hot = hot_engine(case)
    check(results[0].outcomes == [0] * ways + [fm.ERR_HOT_FULL, 0], f"full set outcomes {results[0].outcomes}")
    c = results[0].completion
    check((c.errors, c.code, c.sample_min, c.poisoned) == (0x80, fm.ERR_HOT_FULL, ways, 1), f"full set completion {c}")

    # A full data store on the small build: 255 rows of two beats, a row of four, a row of two
    small = fm.BUILDS["small"]
    table = {"format": "fp32", "rows": 300, "bags": [[0]]}
    store = {"tag": 0x89, "batch": 1, "dim": 16, "hot": True, "tables": [table, {"format": "fp32", "rows": 4, "bags": [[0]]}]}
    wide = {"tag": 0x8A, "batch": 1, "dim": 64, "hot": True, "tables": [{"format": "fp32", "rows": 4, "bags": [[0]]}]}
    entries = [{"job": 1, "table": 1, "rows": list(range(255))}, row(2, 1, 0), row(1, 2, 0), row(1, 2, 1)]
    builder, results, hot = hot_engine({"jobs": [pin_job(entries), store, wide]}, small, 1, "small")
    outcomes = results[0].outcomes
    check(outcomes == [0] * 255 + [fm.ERR_HOT_FULL, 0, fm.ERR_HOT_FULL] and hot.fill == 512,
          f"full store outcomes {outcomes[250:]}, fill {hot.fill}")
    check(hot.fill % 2 == 0, "odd fill pointer")

    # Unpin list and unpin all
    case = {"jobs": [pin_job([row(1, 1, k) for k in range(6)] + [row(1, 2, 0)]), gather,
                     {"kind": "unpin", "tag": 2, "entries": [row(1, 1, 1), row(1, 1, 9), row(1, 2, 0),
                                                              {**row(1, 1, 3), "set_format": "fp8_e5m2"},
                                                              {**row(1, 1, 2), "set_dim": 32},
                                                              {**row(1, 1, 4), "set_format": 7}]},
                     gather]}
    builder, results, hot = hot_engine(case)
    check(hot.entries == 5, f"{hot.entries} entries after unpinning two rows, expected 5")
    check(results[2].outcomes == [0, 0, 0, 0, 0, fm.ERR_DESC_INVALID], f"unpin outcomes {results[2].outcomes}")
    check(hot.fill == 14, f"unpin gave back data-store beats, fill {hot.fill}")
    builder, results, hot = hot_engine({"jobs": case["jobs"] + [{"kind": "unpin_all", "tag": 3,
                                                                 "desc": {"table_addr": 7, "batch": 0}}, gather]})
    check(hot.entries == 0 and hot.fill == 0 and results[4].completion.errors == 0, "unpin all with a bad list address")
    check(len(results[5].hot_hits) == 0, "a hit after unpin all")

    # Rejected pin jobs, and kinds above 4
    for name, desc, code in (("batch zero", {"batch": 0}, fm.ERR_DESC_INVALID),
                             ("list address unaligned", {"table_addr": 0x1000_0010}, fm.ERR_DESC_INVALID),
                             ("list address at 2^48", {"table_addr": 1 << 48}, fm.ERR_DESC_INVALID),
                             ("kind 5", {"kind": 5}, fm.ERR_DESC_INVALID)):
        builder, results, hot = hot_engine({"jobs": [pin_job([row(1, 1, 0)], desc=desc), gather]})
        c = results[0].completion
        check((c.errors, c.code, c.poisoned, c.tag) == (1 << (code - 1), code, 0, 0x77) and hot.entries == 0,
              f"{name}: pin job not rejected ({c})")

    # Bad entries and list read errors
    entries = [{**row(1, 1, 0), "addr_offset": 8}, {**row(1, 1, 1), "set_format": 7}, {**row(1, 1, 2), "set_dim": 8},
               {**row(1, 1, 3), "set_dim": 272}, row(1, 1, 4), row(1, 1, 5), row(1, 1, 6), row(1, 1, 7), row(1, 1, 8)]
    builder, results, hot = hot_engine({"jobs": [pin_job(entries, list_errors=[{"entry": 5}]), gather]})
    want = [fm.ERR_DESC_INVALID] * 4
    first_beat = (builder.jobs[0]["list_addr"] + 5 * 16) // 64
    want += [fm.ERR_RD if (builder.jobs[0]["list_addr"] + k * 16) // 64 == first_beat else 0 for k in range(4, 9)]
    check(results[0].outcomes == want, f"bad entries and a list beat error: {results[0].outcomes}, expected {want}")
    c = results[0].completion
    check((c.errors, c.code, c.sample_min, c.poisoned) == (0x12, fm.ERR_DESC_INVALID, 0, 4 + want.count(fm.ERR_RD)),
          f"completion of bad entries {c}")


def spec_bursts(addr, size):
    first = addr - addr % 64
    beats = -(-(addr - first + size) // 64)
    out = []
    while beats:
        room = (4096 - first % 4096) // 64
        take = min(beats, room)
        out.append((first, take))
        first += take * 64
        beats -= take
    return out


def check_hot_lookups():
    section("hot-row cache lookups, copies and row bursts")
    formats = ("fp32", "fp16", "bf16", "int8", "int4", "fp8_e4m3", "fp8_e5m2")
    bags = [[[0, 1, 5], [45, 7, 0], []]] + [[[0, 1, 5], [2, 7, 0], []]] * 6 + [[[1, 2], [52], [3]]]
    tables = [{"format": f, "rows": 40, "bags": b} for f, b in zip(formats, bags)]
    tables.append({"format": "int8", "rows": 80, "page_offset": "0xf80", "bags": bags[-1]})
    gather = {"tag": 0x90, "batch": 3, "dim": 64, "hot": True, "tables": tables}

    def again(tag, hot, **extra):
        job = {"tag": tag, "batch": 3, "dim": 64, "hot": hot,
               "tables": [{"rows_of": {"job": 1, "table": t + 1}, "bags": b} for t, b in enumerate(bags)]}
        job.update(extra)
        return job

    entries = [{"job": 1, "table": t, "rows": [0, 1, 2]} for t in range(1, 9)] + [row(1, 8, 52)]
    builder, results, hot = hot_engine({"jobs": [pin_job(entries), gather, again(0x91, False)]})
    warm, plain = results[1], results[2]

    # Same table vectors with and without lookups, since memory did not change. Each job has
    # its own dense matrix
    check(np.array_equal(fm.f32_bits(warm.pooled[:, 1:]), fm.f32_bits(plain.pooled[:, 1:])), "a hit differs from a memory read")
    got = [(r.completion.errors, r.completion.code, r.completion.sample_min, r.completion.feature, r.completion.poisoned)
           for r in (warm, plain)]
    check(got[0] == got[1] == (0x08, fm.ERR_IDX_RANGE, 1, 1, 1), f"completions with and without lookups {got}")

    # Bursts: every miss and dense row, never a hit or a poisoned request
    desc = warm.desc
    want_hot, want_cold = [], []
    for sample in range(desc.batch):
        want_hot += spec_bursts(desc.dense_addr + sample * 64 * 4, 256)
        want_cold += spec_bursts(plain.desc.dense_addr + sample * 64 * 4, 256)
        for t, table in enumerate(warm.tables):
            for index in bags[t][sample]:
                if index >= table.rows:
                    continue
                bursts = spec_bursts(table.base + index * fm.row_pitch(table.fmt, 64), fm.row_bytes(table.fmt, 64))
                want_cold += bursts
                if index not in (0, 1, 2) and not (t == 7 and index == 52):
                    want_hot += bursts
    check(sorted(warm.row_bursts) == sorted(want_hot), f"row bursts with hits: {len(warm.row_bursts)}, expected {len(want_hot)}")
    check(sorted(plain.row_bursts) == sorted(want_cold), f"row bursts without lookups: {len(plain.row_bursts)}, expected {len(want_cold)}")
    check(len(spec_bursts(warm.tables[7].base + 52 * 80, 72)) == 2, "the page-crossing INT8 row is not split")
    check((hot.counts["lookups"], hot.counts["hits"]) == (45, 30) and len(warm.hot_hits) == 30,
          f"lookups {hot.counts['lookups']} and hits {hot.counts['hits']}, expected 45 and 30")

    # The copy is taken at pin time
    patch = {"jobs": [pin_job([row(1, 1, 0)]), dict(gather, patch=[row(1, 1, 0)]), again(0x92, True), again(0x93, False)]}
    builder, results, hot = hot_engine(patch)
    check(np.array_equal(fm.f32_bits(results[1].pooled[:, 1]), fm.f32_bits(results[2].pooled[:, 1]))
          and results[2].stale_hits == 2,
          "a hit after a memory change does not read the pinned copy")
    check(not np.array_equal(fm.f32_bits(results[2].pooled[0, 1]), fm.f32_bits(results[3].pooled[0, 1])),
          "a gather without lookups does not read the changed row")


def check_hot_ecc():
    section("hot-row cache ECC and tag parity")
    gather = {"tag": 0x99, "batch": 2, "dim": 16, "hot": True,
              "tables": [{"format": "fp8_e4m3", "rows": 16, "bags": [[1], [1, 1]]},
                         {"format": "int8", "rows": 16, "bags": [[0], [2]]}]}

    def one(entry, target, bits, word=0):
        case = {"jobs": [pin_job([entry], hot_inject={"target": target, "bits": bits, "word": word}), gather]}
        builder, results, hot = hot_engine(case)
        return results[1], hot

    # FP8 row 1 sits at bytes 16 to 31 of its beat, in codewords 2 and 3
    for word, bits, want in ((2, [5], (3, 0, 0)), (3, [1, 70], (0, 3, 3)), (0, [1, 2], (0, 0, 0)), (4, [7], (0, 0, 0)),
                             (2, [72], (0, 0, 0))):
        result, hot = one(row(1, 1, 1), "data", bits, word)
        got = (hot.counts["corrected"], hot.counts["uncorrected"], result.completion.poisoned)
        check(got == (want[0], want[1], 2 if want[1] else 0), f"data flip word {word} bits {bits}: {got}")

    # INT8 row 0: elements in codewords 0 and 1, scale and bias bytes in codeword 2 not checked
    result, hot = one(row(1, 2, 0), "data", [3, 4], 2)
    check(hot.counts["uncorrected"] == 0 and result.completion.errors == 0, "scale and bias bytes checked in the data store")
    result, hot = one(row(1, 2, 0), "side", [9])
    check(hot.counts["corrected"] == 1 and result.completion.errors == 0, "side single flip")
    result, hot = one(row(1, 2, 0), "side", [9, 66])
    bursts_clean = len(one(row(1, 2, 0), "side", [80])[0].row_bursts)
    check(hot.counts["uncorrected"] == 1 and result.completion.code == fm.ERR_ECC_UE and result.completion.feature == 2
          and len(result.row_bursts) == bursts_clean and hot.counts["hits"] == 1,
          f"side double flip: {result.completion}, bursts {len(result.row_bursts)}")

    # Tag flips: one bit fails parity on every lookup of the set, two bits change the entry
    result, hot = one(row(1, 1, 1), "tag", [61])
    check(hot.counts["parity"] == 3 and hot.counts["hits"] == 0, f"parity bit flip: {hot.counts}")
    result, hot = one(row(1, 1, 1), "tag", [4])
    check(hot.counts["parity"] == 3 and hot.counts["hits"] == 0, f"address bit flip: {hot.counts}")
    result, hot = one(row(1, 1, 1), "tag", [10, 20])
    check(hot.counts["parity"] == 0 and hot.counts["hits"] == 0 and hot.entries == 1, f"two-bit tag flip: {hot.counts}")
    result, hot = one(row(1, 1, 1), "reserved", [3])
    check(hot.inject & fm.HOT_INJECT_ARM and hot.counts["hits"] == 3, "reserved target")

    # A BF16 row of D = 128 split at 4 KB after its second beat. Holding its first read back moves
    # the flip into chunk 1, and a double error in either chunk makes the whole bag NaN and
    # counts it once
    wide = {"tag": 0x9a, "batch": 3, "dim": 128, "hot": True,
            "tables": [{"format": "bf16", "rows": 4, "page_offset": "0xf80", "bags": [[0], [1, 0], [2]]}]}
    for held, beat in ((False, 0), (True, 2)):
        pin = pin_job([row(1, 1, 0)], hot_inject={"target": "data", "bits": [1, 2], "word": 3})
        if held:
            pin["row_delays"] = [{"entry": 0, "beat": 0, "cycles": 2000}]
        builder, results, hot = hot_engine({"jobs": [pin, wide]})
        start = fm.unpack_hot_tag(hot.ways[fm.hot_set(results[1].tables[0].base, hot.build.hot_sets)][0].tag)[3]
        pooled = fm.f32_bits(results[1].pooled[:, 1])
        check(list(hot.data_flip) == [(start + beat, 3)], f"flip with the first read held {held}: {hot.data_flip}")
        check((pooled[:2] == fm.FP32_QNAN).all() and not (pooled[2] == fm.FP32_QNAN).any()
              and results[1].completion.poisoned == 2 and hot.counts["uncorrected"] == 2,
              f"double error in beat {beat}: {results[1].completion}")

    # Reset empties the cache and disarms the injection
    builder, results, hot = hot_engine({"jobs": [pin_job([row(1, 1, 1)]), gather]})
    hot.write_inject(0x10005)
    builder.engine.reset()
    check(hot.entries == 0 and hot.fill == 0 and hot.inject == 0 and hot.counts["lookups"] == 0, "reset leaves cache state")


# Backward scatter-add, laid out by the generator and given exact values

def slow_grad_set(addr, sets):
    """Set bit k is the XOR of every address bit A[6 + i] with i mod log2(sets) = k."""
    width = sets.bit_length() - 1
    folded = 0
    for i in range(42):
        folded ^= ((addr >> (6 + i)) & 1) << (i % width)
    return folded


def backward(tables, **extra):
    spec = {"kind": "backward", "tag": 0x66, "batch": len(tables[0].get("bags", [[0]])), "dim": 16, "tables": tables}
    spec.update(extra)
    return spec


class GradImage:
    """A case laid out by the generator, whose gradients and rows a test sets before running the
    model on a fresh engine."""

    def __init__(self, case, build=fm.BUILDS["default"], build_name="default"):
        self.build = build
        self.builder = gen.CaseBuilder(case, build, 1)
        self.builder.build_name = build_name
        self.builder.build_case()
        self.mem = self.builder.mem

    def info(self, job):
        return self.builder.jobs[job]

    def row_addr(self, job, table, index):
        tinfo = self.info(job)["tables"][table - 1]
        return tinfo["base"] + index * tinfo["pitch"]

    def set_row(self, job, table, index, values):
        dim = self.info(job)["dim"]
        self.mem.write(self.row_addr(job, table, index), np.broadcast_to(np.float32(values), dim).astype("<f4").tobytes())

    def row(self, job, table, index):
        data, _ = self.mem.read(self.row_addr(job, table, index), 4 * self.info(job)["dim"])
        return np.frombuffer(data, dtype="<f4")

    def set_dy(self, job, sample, table, values):
        info = self.info(job)
        addr = info["dense_addr"] + (sample * len(info["tables"]) + table - 1) * info["dy_pitch"]
        values = np.broadcast_to(np.float32(values), info["dim"])
        if info["dy_bf16"]:
            self.mem.write(addr, fm.f32_to_bf16_bits(values).astype("<u2").tobytes())
        else:
            self.mem.write(addr, values.astype("<f4").tobytes())

    def run(self, injects=None):
        self.engine = fm.Engine(self.mem, self.build)
        results = []
        for info, image in zip(self.builder.jobs, self.builder.desc_images):
            self.mem.write(info["desc_addr"], image)
            if injects and info["number"] in injects:
                self.engine.grad.write_inject(injects[info["number"]])
            results.append(self.engine.run_job(info["desc_addr"]))
        return results


def same_grad_set(skip, ref=0):
    return {"same_grad_set_as": row(0, 1, ref), "skip": skip}


def check_grad_set_fold():
    section("backward set fold")
    rng = np.random.default_rng(41)
    addrs = [int(a) * 64 for a in rng.integers(0, 1 << 42, 4000, dtype=np.uint64)] + [0, (1 << 48) - 64]
    for sets in (4, 8, 16, 32, 64):
        misses = [a for a in addrs if fm.grad_set(a, sets) != slow_grad_set(a, sets)]
        check(not misses, f"set fold of {sets} sets differs at 0x{misses[0]:x}" if misses else "")

    # Seven 6-bit slices of bits 47:6, and five 5-bit slices with the last padded
    for addr in addrs[:300]:
        want = 0
        for shift in range(6, 48, 6):
            want ^= (addr >> shift) & 0x3F
        check(fm.grad_set(addr, 64) == want, f"64-set fold of 0x{addr:x}")
        want = 0
        for shift in range(6, 48, 5):
            want ^= (addr >> shift) & 0x1F & ((1 << (48 - shift)) - 1)
        check(fm.grad_set(addr, 32) == want, f"32-set fold of 0x{addr:x}")
    print(f"model: {len(addrs)} addresses folded for 4 to 64 sets")


def check_grad_modes():
    section("backward coefficients of each mode and dY format")

    # Sum, FP32 gradients: row 1 takes two lookups of sample 0, row 2 one of each sample
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1, 2, 1], [2]]}])]})
    for index in range(8):
        image.set_row(0, 1, index, np.arange(16) * 0.5)
    image.set_dy(0, 0, 1, 3.0)
    image.set_dy(0, 1, 1, -1.25)
    result = image.run()[0]
    base = np.arange(16) * 0.5
    check(np.array_equal(image.row(0, 1, 1), base + 6.0) and np.array_equal(image.row(0, 1, 2), base + 1.75)
          and np.array_equal(image.row(0, 1, 0), base), "sum mode rows")
    check([w.addr for w in result.grad_writes] == [image.row_addr(0, 1, 1), image.row_addr(0, 1, 2)],
          "rows written in entry order")
    check((result.grad_contrib, result.grad_merged, len(result.grad_groups)) == (4, 2, 1),
          f"sum mode counts {result.grad_contrib} {result.grad_merged} {len(result.grad_groups)}")
    check(result.completion.errors == 0 and result.completion.poisoned == 0, f"sum mode completion {result.completion}")

    # Mean: c = fp32(fp32(1/3) * g), added twice into row 4, once into row 5
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[4, 5, 4]]}], mode="mean")]})
    for index in range(8):
        image.set_row(0, 1, index, 10.0)
    image.set_dy(0, 0, 1, 1.0)
    image.run()
    third = np.float32(np.float32(1.0 / 3.0) * np.float32(1.0))
    check(np.float32(1.0 / 3.0) == fm.reciprocal(3), "reciprocal of 3")
    check(np.all(image.row(0, 1, 4) == np.float32(np.float32(10.0) + np.float32(third + third))),
          "mean mode row of two lookups")
    check(np.all(image.row(0, 1, 5) == np.float32(np.float32(10.0) + third)), "mean mode row of one lookup")

    # Weighted, BF16 gradients: 1.5 widened exactly, weights 0.5 and -2
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[3, 6]], "weights": [0.5, -2.0]}], mode="wsum",
                                         dy_bf16=True)]})
    image.set_row(0, 1, 3, 1.0)
    image.set_row(0, 1, 6, 1.0)
    image.set_dy(0, 0, 1, 1.5)
    image.run()
    check(np.all(image.row(0, 1, 3) == 1.75) and np.all(image.row(0, 1, 6) == -2.0), "weighted mode with BF16 dY")

    # A BF16 gradient is widened exactly, its low half never rounds
    info = image.info(0)
    image.mem.write(info["dense_addr"], np.full(16, 0x3F81, dtype="<u2").tobytes())
    image.set_row(0, 1, 3, 0.0)
    image.set_row(0, 1, 6, 0.0)
    image.run()
    check(np.all(fm.f32_bits(image.row(0, 1, 3)) == fm.f32_bits(np.float32(0.5) * fm.bf16_bits_to_f32(0x3F81))),
          "BF16 gradient widened exactly")

    # NaN gradient and NaN row become the canonical NaN
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1], [2]]}])]})
    image.mem.write(image.info(0)["dense_addr"], np.full(16, 0xFFA00001, dtype="<u4").tobytes())
    image.mem.write(image.row_addr(0, 1, 2), np.full(16, 0x7F800001, dtype="<u4").tobytes())
    image.run()
    check(np.all(fm.f32_bits(image.row(0, 1, 1)) == fm.FP32_QNAN), "NaN gradient gives the canonical NaN")
    check(np.all(fm.f32_bits(image.row(0, 1, 2)) == fm.FP32_QNAN), "NaN row gives the canonical NaN")

    # Empty bags read no dY and contribute nothing, in mean mode as in the others
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[], [1], []]}], mode="mean")]})
    result = image.run()[0]
    check(len(result.row_bursts) == 2 and result.grad_contrib == 1, f"empty bags: {result.row_bursts}")

    # Two tables with the same rows share entries, because the key is the address
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1]]}, {"same_as": 1, "bags": [[1]]}])]})
    image.set_row(0, 1, 1, 0.0)
    image.set_dy(0, 0, 1, 1.0)
    image.set_dy(0, 0, 2, 2.0)
    result = image.run()[0]
    check(np.all(image.row(0, 1, 1) == 3.0) and len(result.grad_writes) == 1 and result.grad_merged == 1,
          "tables of the same rows share an entry")

    # dY of sample s and table t at dY + (s * T + t - 1) * pitch, BF16 pitch rounded to 64 bytes
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[0], [1]]}, {"rows": 8, "bags": [[2], [3]]}],
                                         dim=48, dy_bf16=True)]})
    result = image.run()[0]
    dy = image.info(0)["dense_addr"]
    check([addr - dy for addr, _ in result.row_bursts[:4]] == [0, 256, 128, 384] and result.row_bursts[0][1] == 2,
          f"dY addresses {result.row_bursts[:4]}")


def check_grad_groups():
    section("backward groups: set and word closes, entry order, repeats")
    mid = fm.BUILDS["mid"]

    # Three rows of one set close the group of two ways; row A opens again in the next group
    bags = [[0, same_grad_set(0), same_grad_set(1), 0]]
    image = GradImage({"jobs": [backward([{"rows": 512, "bags": bags}])]}, mid, "mid")
    for index in range(512):
        image.set_row(0, 1, index, 1.0)
    image.set_dy(0, 0, 1, 2.0 ** -24)
    result = image.run()[0]
    a, b, c = [image.row_addr(0, 1, i) for i in image.builder.jobs[0]["tables"][0]["indices"][:3]]
    check(fm.grad_set(a, 8) == fm.grad_set(b, 8) == fm.grad_set(c, 8), "rows drawn into one set")
    check([[e.addr for e in g.entries] for g in result.grad_groups] == [[a, b], [c, a]],
          f"groups closed by a full set: {[[hex(e.addr) for e in g.entries] for g in result.grad_groups]}")

    # The review case: fp32(fp32(1 + 2^-24) + 2^-24) stays 1.0, where adding into the closed
    # group would give fp32(1 + 2^-23)
    check(np.all(image.row(0, 1, 0) == 1.0), f"row in two groups: {image.row(0, 1, 0)[0]!r}")
    check([w.addr for w in result.grad_writes] == [a, b, c, a], "write order of two groups")
    check(result.grad_merged == 0 and result.grad_contrib == 4, "no merge across a close")

    # Rows of 4 words in 33 different sets: the 128 words are full after 32 rows
    image = GradImage({"jobs": [backward([{"rows": 512, "bags": [[0]]}], dim=256)]})
    chosen = {}
    for index in range(512):
        chosen.setdefault(slow_grad_set(image.row_addr(0, 1, index), 64), index)
    rows = list(chosen.values())[:33]
    image = GradImage({"jobs": [backward([{"rows": 512, "bags": [rows]}], dim=256)]})
    result = image.run()[0]
    check([len(g.entries) for g in result.grad_groups] == [32, 1], "group closed by full words")

    # Lowest free way, and no room once both ways of the set hold an entry
    group = fm.GradGroup(mid)
    check([group.open(64 * k, 16) for k in (0, 9, 18)] == [0, 1, None], "ways 0 and 1, then no room")

    # A row repeated back to back and three lookups apart merges; counted once per merge
    image = GradImage({"jobs": [backward([{"rows": 16, "bags": [[5, 5, 1, 2, 3, 5]]}])]})
    result = image.run()[0]
    check(result.grad_merged == 2 and len(result.grad_writes) == 4, "repeats back to back and three apart")


def check_grad_errors():
    section("backward errors and completion entry")

    # dY read error: the bag contributes nothing, the other bags do
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1, 2], [3]]}],
                                         errors=[{"kind": "dy", "sample": 0, "table": 1}])]})
    result = image.run()[0]
    expect_completion("dY read error", result.completion, fm.ERR_RD, sample=0, feature=1, poisoned=1,
                      errors=1 << 4, tag=0x66)
    check([w.addr for w in result.grad_writes] == [image.row_addr(0, 1, 3)], "only the clean bag is written")

    # Destination row read error: the row is not written, at its first contribution
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1], [2, 4]]}, {"same_as": 1, "bags": [[4], [5]]}],
                                         errors=[{"kind": "row", "table": 1, "row": 4, "beat": 0}])]})
    result = image.run()[0]
    expect_completion("row read error", result.completion, fm.ERR_RD, sample=1, feature=1, poisoned=1)
    check(len(result.grad_writes) == 3, "three rows written around the failed one")

    # Index out of range: the other lookups of the bag contribute
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1, 8, 2]]}])]})
    result = image.run()[0]
    expect_completion("index out of range", result.completion, fm.ERR_IDX_RANGE, feature=1, poisoned=1)
    check(result.grad_contrib == 2 and len(result.grad_writes) == 2, "other lookups contribute")

    # First error by sample before feature, although the walk takes table 1 first
    tables = [{"rows": 8, "bags": [[1], [9]]}, {"rows": 8, "bags": [[9], [1]]}]
    result = GradImage({"jobs": [backward(tables)]}).run()[0]
    expect_completion("lowest sample first", result.completion, fm.ERR_IDX_RANGE, sample=0, feature=2, poisoned=2)

    # Lowest code of a bag: an out-of-range index in the first beat of the list and a failed
    # read of the second beat
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[9] + [1] * 15 + [2]]}],
                                         errors=[{"kind": "index", "table": 1, "pos": 16}])]})
    expect_completion("lowest code of a bag", image.run()[0].completion, fm.ERR_IDX_RANGE, feature=1, poisoned=1,
                      errors=1 << 3)

    # Offset error: no contribution and no dY read required
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1], [2]], "offsets": [0, 2, 1]}])]})
    result = image.run()[0]
    expect_completion("offset error", result.completion, fm.ERR_OFFSET, sample=1, feature=1, poisoned=1)
    check(len(result.optional_bursts) == 1, f"dY read of an offset-poisoned bag is optional: {result.optional_bursts}")

    # Write error alone: at the first failing row's first contribution, not counted as poisoned
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1], [3, 2]]}],
                                         errors=[{"kind": "row_write", "table": 1, "row": 2}])]})
    result = image.run()[0]
    expect_completion("write error alone", result.completion, fm.ERR_WR, sample=1, feature=1, poisoned=0,
                      errors=1 << 6)

    # Write error behind a bag error
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1, 9], [2]]}],
                                         errors=[{"kind": "row_write", "table": 1, "row": 2}])]})
    expect_completion("write error behind another error", image.run()[0].completion, fm.ERR_IDX_RANGE, feature=1,
                      poisoned=1, errors=(1 << 3) | (1 << 6))

    # Rejections: a table not FP32, the out address ignored, kind 5 rejected
    got = GradImage({"jobs": [backward([{"rows": 8, "format": "bf16", "bags": [[1]]}])]}).run()[0].completion
    expect_completion("BF16 destination table", got, fm.ERR_DESC_INVALID, errors=2, tag=0x66)
    got = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1]]}], desc={"out_addr": 0x44})]}).run()[0].completion
    expect_completion("out address ignored", got, 0, errors=0)
    got = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1]]}], desc={"dense_addr": 0x1000_0020})]}).run()[0]
    expect_completion("dY address unaligned", got.completion, fm.ERR_DESC_INVALID, errors=2)
    got = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1]]}], desc={"kind": 5})]}).run()[0].completion
    expect_completion("kind 5", got, fm.ERR_DESC_INVALID, errors=2)
    got = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1]], "entry": {"weight_addr": 0x44}}])]}).run()[0]
    expect_completion("weight address ignored in sum mode", got.completion, 0, errors=0)


def check_grad_ecc():
    section("backward accumulator ECC and injection")
    value = gen.grad_inject_value

    # Two bits in the first entry's word, hit again before the flush: poisoned in the loop
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1, 2, 1]]}])]})
    result = image.run({0: value({"bits": [3, 40], "codeword": 2})})[0]
    grad = image.engine.grad
    expect_completion("two bits hit again", result.completion, fm.ERR_ECC_UE, feature=1, poisoned=1, errors=1 << 5)
    check(grad.counts["uncorrected"] == 1 and grad.counts["corrected"] == 0 and not grad.inject & fm.GRAD_INJECT_ARM,
          f"two bits hit again: counters {grad.counts}")
    check(len(result.optional_bursts) == 1 and len(result.grad_writes) == 1, "poisoned row read optional, not written")

    # Two bits in a word not hit again: found at the flush
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1, 2, 2]]}])]})
    result = image.run({0: value({"bits": [70, 71], "codeword": 31})})[0]
    expect_completion("two bits at the flush", result.completion, fm.ERR_ECC_UE, feature=1, poisoned=1)
    check(image.engine.grad.counts["uncorrected"] == 1 and len(result.optional_bursts) == 0, "flush double error")

    # One bit: corrected once, in the loop or at the flush, and the rows are written
    for bags in ([[1, 1]], [[1, 2]]):
        image = GradImage({"jobs": [backward([{"rows": 8, "bags": bags}])]})
        result = image.run({0: value({"bits": [9], "codeword": 5})})[0]
        check(image.engine.grad.counts["corrected"] == 1 and result.completion.errors == 0
              and len(result.grad_writes) == len(set(bags[0])), f"single flip with bags {bags}")

    # Injection left armed by a job without contributions
    image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[]]}]), backward([{"rows": 8, "bags": [[3, 3]]}])]})
    results = image.run({0: value({"bits": [1, 2]})})
    check(results[1].completion.code == fm.ERR_ECC_UE and image.engine.grad.counts["uncorrected"] == 1,
          "armed flip carried to the next job's first word")

    # Clean runs at every D count nothing
    for dim in range(16, 257, 16):
        image = GradImage({"jobs": [backward([{"rows": 8, "bags": [[1, 2, 1, 3]]}], dim=dim)]})
        image.run()
        check(image.engine.grad.counts["corrected"] == image.engine.grad.counts["uncorrected"] == 0, f"D {dim} clean")


def check_grad_cache():
    section("backward write-update of pinned rows")
    gather = {"tag": 0x88, "batch": 1, "dim": 32, "hot": True, "tables": [{"rows_of": {"job": 0, "table": 1},
                                                                          "bags": [[1, 2, 3]]}]}
    case = {"jobs": [backward([{"rows": 8, "bags": [[1, 2]]}], dim=32),
                     pin_job([row(0, 1, 1), row(0, 1, 3), {"job": 0, "table": 1, "row": 2, "set_dim": 16}]),
                     backward([{"rows_of": {"job": 0, "table": 1}, "bags": [[1, 2, 3]]}], dim=32), gather]}
    builder, results = gen.run_case(case, fm.BUILDS["default"], 1)
    hot = builder.engine.hot
    check(results[2].hot_updated == 2 and hot.counts["updated"] == 2, f"updates {results[2].hot_updated}")
    check(len(results[3].hot_hits) == 2 and results[3].stale_hits == 0, "gather hits the updated rows")
    check(len([b for b in results[3].row_bursts if b[1] > 0]) == 2, f"one missed row burst {results[3].row_bursts}")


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


def check_onnx(hand_jobs):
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

    # Gathers with cache hits are checked against memory, and left out once a pinned row changed
    tables = [table("int8", 20, [[1, 2, 3], [4, 1]]), table("fp8_e5m2", 20, [[5, 6], [7]])]
    gather = job(tables, dim=32, hot=True)
    again = job([{"rows_of": {"job": 1, "table": t + 1}, "bags": spec["bags"]} for t, spec in enumerate(tables)],
                dim=32, hot=True)
    pin = {"kind": "pin", "tag": 1, "entries": [{"job": 1, "table": 1, "rows": [1, 2]}, {"job": 1, "table": 2, "row": 5}]}
    builder, results = run({"jobs": [pin, dict(gather, patch=[{"job": 1, "table": 1, "row": 1}]), again]}, seed=6)
    checked, misses = onnx_check.check_results(builder.mem, results)
    check(len(results[1].hot_hits) == 4 and results[2].stale_hits == 2 and checked == 1 and misses == 0,
          f"onnxruntime cross-check of cache jobs: {checked} jobs, {misses} misses")

    # Backward jobs of every mode and both dY formats, with groups closed on the mid build and a
    # gather that reads the rows they wrote
    mid = fm.BUILDS["mid"]
    hot_rows = [[int(i) for i in np.random.default_rng(7).integers(0, 12, 20)] for _ in range(4)]
    jobs = [
        backward([{"rows": 40, "bags": hot_rows}, {"same_as": 1, "bags": [[1, 2], [], [3] * 5, [39]]}], dim=64),
        backward([{"rows_of": {"job": 0, "table": 1}, "bags": [[k % 40 for k in range(30)]] * 3}], dim=64,
                 mode="mean", dy_bf16=True),
        backward([{"rows": 300, "bags": [[int(i) for i in np.random.default_rng(8).integers(0, 300, 60)]] * 2}],
                 dim=128, mode="wsum"),
        {"tag": 0x99, "batch": 1, "dim": 64, "tables": [{"rows_of": {"job": 0, "table": 1}, "bags": [[1, 2, 3]]}]},
    ]
    builder, results = gen.run_case({"jobs": jobs}, mid, 9, "mid")
    check(sum(len(r.grad_groups) for r in results[:3]) > 3, "backward cross-check closes groups")
    checked, misses = onnx_check.check_results(builder.mem, results)
    check(checked == 4 and misses == 0, f"onnxruntime cross-check of backward jobs: {checked} jobs, {misses} misses")

    # The tolerance must still see a wrong row element
    result = results[2]
    write = result.grad_writes[-1]
    values = np.frombuffer(write.data, dtype="<f4").copy()
    values[7] = values[7] * np.float32(1.001) + np.float32(1e-3)
    write.data = values.astype("<f4").tobytes()
    misses, _ = onnx_check.check_backward(builder.mem, result, log=lambda _: None)
    check(misses > 0, "onnxruntime cross-check misses a wrong backward row")

    # Check the jobs with FP8 tables, which the graph widens with its own Cast
    for image, result in hand_jobs:
        checked, misses = onnx_check.check_results(image.mem, [result])
        check(checked == 1 and misses == 0, f"onnxruntime cross-check of FP8 tables: {checked} jobs, {misses} misses")
    image, result = hand_jobs[0]
    for feature in (6, 7):
        saved = result.pooled[1, feature, 9]
        result.pooled[1, feature, 9] = fm.round_to_bf16(np.array([saved * 1.05 + 0.5], dtype=np.float32))[0]
        misses = onnx_check.check_job(image.mem, result, log=lambda _: None)
        check(misses > 0, f"onnxruntime cross-check misses a wrong pooled vector of FP8 feature {feature}")
        result.pooled[1, feature, 9] = saved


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
        check_fp8_decoding()
        check_fp8_nan()
        check_pooling_order()
        check_dot_order()
        check_pair_positions()
        check_descriptor_rules()
        check_bag_rules()
        check_layout_and_modes()
        hand_jobs = check_seven_formats()
        check_fp8_row_size()
        check_hot_set_fold()
        check_hot_tag()
        check_hot_pin_rules()
        check_hot_lookups()
        check_hot_ecc()
        check_grad_set_fold()
        check_grad_modes()
        check_grad_groups()
        check_grad_errors()
        check_grad_ecc()
        check_grad_cache()
        check_generator(args.out)
        check_directed_cases(args.out)
        check_onnx(hand_jobs)
    if failures:
        print(f"FAIL model: {len(failures)} checks missed")
        sys.exit(1)
    print("PASS model")


if __name__ == "__main__":
    main()
