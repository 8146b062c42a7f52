#!/usr/bin/env python3
"""Floating-point primitive test vectors."""

import argparse
import pathlib
import sys

import ml_dtypes
import numpy as np

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
FP32_MIN_NORMAL = 2.0**-126

# operands every two-input module meets in all pairings
FP32_GRID = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x00000003, 0x00400000,
    0x007FFFFF, 0x807FFFFF, 0x00800000, 0x80800000, 0x00800001, 0x33800000,
    0x34000000, 0x3F000000, 0x3F7FFFFF, 0x3F800000, 0xBF800000, 0x3F800001,
    0x3FC00000, 0x40000000, 0x4B800000, 0x7F000000, 0x7F7FFFFF, 0xFF7FFFFF,
    0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0x7FBFFFFF,
    0xFFFFFFFF,
]
BF16_GRID = [
    0x0000, 0x8000, 0x0001, 0x8001, 0x0003, 0x0040, 0x007F, 0x807F, 0x0080,
    0x8080, 0x0081, 0x3F00, 0x3F7F, 0x3F80, 0xBF80, 0x3F81, 0x3FC0, 0x3FFF,
    0x4000, 0x7F00, 0x7F7F, 0xFF7F, 0x7F80, 0xFF80, 0x7FC0, 0xFFC0, 0x7F81,
    0x7FBF, 0xFFFF,
]
FP32_NANS = [0x7F800001, 0x7FC00000, 0x7FC00001, 0x7FFFFFFF, 0x7FBFFFFF,
             0xFF800001, 0xFFC00000, 0xFFFFFFFF]


class VectorSet:
    """Labelled operand blocks of one module."""

    def __init__(self, module):
        self.module = module
        self.classes = []
        self.blocks = []

    def add(self, label, a, b=None):
        a = np.asarray(a, dtype=np.uint32).ravel()
        b = np.zeros_like(a) if b is None else np.asarray(b, dtype=np.uint32).ravel()
        if a.size != b.size:
            sys.exit(f"{self.module} {label}: operand counts differ")
        if a.size == 0:
            return
        if label not in self.classes:
            self.classes.append(label)
        self.blocks.append((self.classes.index(label), a, b))

    def arrays(self):
        ids = np.concatenate([np.full(a.size, c, np.uint32) for c, a, _ in self.blocks])
        a = np.concatenate([a for _, a, _ in self.blocks])
        b = np.concatenate([b for _, _, b in self.blocks])
        return ids, a, b


def f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def bf16_to_f32(bits):
    return np.asarray(bits, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)


def canonical32(values):
    bits = np.asarray(values, dtype=np.float32).view(np.uint32).copy()
    bits[np.isnan(values)] = FP32_QNAN
    return bits


def pack32(sign, exponent, fraction):
    return ((np.asarray(sign, np.uint32) & 1) << 31) | \
        ((np.asarray(exponent, np.uint32) & 0xFF) << 23) | \
        (np.asarray(fraction, np.uint32) & 0x7FFFFF)


def pack16(sign, exponent, fraction):
    return ((np.asarray(sign, np.uint32) & 1) << 15) | \
        ((np.asarray(exponent, np.uint32) & 0xFF) << 7) | \
        (np.asarray(fraction, np.uint32) & 0x7F)


def grid_pairs(grid):
    values = np.array(grid, dtype=np.uint32)
    return np.repeat(values, values.size), np.tile(values, values.size)


def tie_parity(exact):
    """Return (is_tie, truncated_is_odd) for exact float64 values."""
    with np.errstate(all="ignore"):
        nearest = exact.astype(np.float32)
        toward_zero = np.where(np.abs(nearest.astype(np.float64)) <= np.abs(exact),
                               nearest, np.nextafter(nearest, np.float32(0)))
        away = np.nextafter(toward_zero, np.copysign(np.float32(np.inf), exact).astype(np.float32))
        low = exact - toward_zero.astype(np.float64)
        high = away.astype(np.float64) - exact
        tie = np.isfinite(exact) & (low != 0) & (low == high)
    return tie, (toward_zero.view(np.uint32) & 1).astype(bool)


def add_ties(vectors, a, b, exact, rounded):
    """Keep the exact ties of a candidate set, labelled by the truncated LSB."""
    tie, odd = tie_parity(exact)
    nearest = exact.astype(np.float32).view(np.uint32)
    if np.any(nearest[tie] != rounded.view(np.uint32)[tie]):
        sys.exit(f"{vectors.module}: float64 rounding disagrees with the float32 result")
    vectors.add("tie_even", a[tie & ~odd], b[tie & ~odd])
    vectors.add("tie_odd", a[tie & odd], b[tie & odd])
    return int(np.count_nonzero(tie & ~odd)), int(np.count_nonzero(tie & odd))


def split(total, shares):
    counts = [int(total * share) for share in shares]
    counts[0] += total - sum(counts)
    return counts


# FP32 adder

def adder_vectors(rng, random_count):
    vectors = VectorSet("fsh_fp32_add")

    def frac(n):
        return rng.integers(0, 1 << 23, n, dtype=np.uint32)

    def sign(n):
        return rng.integers(0, 2, n, dtype=np.uint32)

    vectors.add("special_grid", *grid_pairs(FP32_GRID))

    # signed zeros
    zeros = np.array([0x00000000, 0x80000000], np.uint32)
    vectors.add("signed_zero", np.repeat(zeros, 2), np.tile(zeros, 2))
    x = np.concatenate([pack32(sign(1500), rng.integers(0, 255, 1500), frac(1500)),
                        np.array([0x00000001, 0x007FFFFF, 0x7F7FFFFF, 0x3F800000], np.uint32)])
    vectors.add("signed_zero", x, x ^ 0x80000000)
    vectors.add("signed_zero", np.repeat(zeros, 500), pack32(sign(1000), rng.integers(0, 255, 1000), frac(1000)))
    vectors.add("signed_zero", pack32(sign(1000), rng.integers(0, 255, 1000), frac(1000)), np.repeat(zeros, 500))

    # subnormal operands and results
    vectors.add("subnormal", [0x007FFFFF, 0x00000001, 0x807FFFFF, 0x00800000, 0x00400000],
                [0x00000001, 0x007FFFFF, 0x80000001, 0x807FFFFF, 0x00400000])
    vectors.add("subnormal", pack32(sign(2000), 0, frac(2000)), pack32(sign(2000), 0, frac(2000)))
    vectors.add("subnormal", pack32(sign(2000), 0, frac(2000)), pack32(sign(2000), rng.integers(1, 4, 2000), frac(2000)))
    vectors.add("subnormal", pack32(0, rng.integers(1, 3, 2000), frac(2000)),
                pack32(1, rng.integers(1, 3, 2000), frac(2000)))

    # infinities
    finite = pack32(sign(500), rng.integers(0, 255, 500), frac(500))
    infinity = np.array([0x7F800000, 0xFF800000] * 250, np.uint32)
    vectors.add("infinity", infinity, finite)
    vectors.add("infinity", finite, infinity)
    vectors.add("infinity", [0x7F800000, 0xFF800000, 0x7F800000, 0xFF800000],
                [0x7F800000, 0xFF800000, 0xFF800000, 0x7F800000])

    # NaN inputs and invalid sums
    nans = np.array(FP32_NANS, np.uint32)
    nan = np.concatenate([nans, pack32(sign(400), 0xFF, rng.integers(1, 1 << 23, 400))])
    other = pack32(sign(nan.size), rng.integers(0, 256, nan.size), frac(nan.size))
    vectors.add("nan", nan, other)
    vectors.add("nan", other, nan)
    vectors.add("nan", nan, nan[::-1])

    # overflow
    vectors.add("overflow", [0x7F7FFFFF, 0xFF7FFFFF, 0x7F7FFFFF, 0x7F7FFFFF, 0x7F7FFFFF, 0x7F7FFFFE, 0x7F000000],
                [0x7F7FFFFF, 0xFF7FFFFF, 0x73800000, 0x737FFFFF, 0x73800001, 0x73800000, 0x7F000000])
    s = sign(2000)
    vectors.add("overflow", pack32(s, rng.integers(253, 255, 2000), frac(2000)),
                pack32(s, rng.integers(230, 255, 2000), frac(2000)))

    # rounding ties, kept only where the float64 sum is exactly halfway
    n = 6000
    exponent_a = rng.integers(27, 250, n)
    a = pack32(sign(n), exponent_a, frac(n))
    pick = rng.integers(0, 4, n)
    b_exponent = np.select([pick == 0, pick == 1, pick == 2], [exponent_a, exponent_a - 24, exponent_a - 23],
                           exponent_a - 25)
    b_fraction = np.where(pick == 0, frac(n), np.where(pick == 2, 0x400000, 0))
    b_sign = np.where(pick == 0, a >> 31, sign(n))
    b = pack32(b_sign, b_exponent, b_fraction)
    a[pick == 3] &= 0xFF800000
    with np.errstate(all="ignore"):
        exact = f32(a).astype(np.float64) + f32(b).astype(np.float64)
        rounded = f32(a) + f32(b)
    ties = add_ties(vectors, a, b, exact, rounded)

    # cancellation
    n = 3000
    a = pack32(sign(n), rng.integers(0, 255, n), frac(n))
    vectors.add("cancel", a, a ^ 0x80000000)
    delta = rng.integers(1, 64, n, dtype=np.uint32)
    b = np.where((a & 0x7FFFFFFF) > delta, a - delta, a + delta) ^ 0x80000000
    vectors.add("cancel", a, b)
    vectors.add("cancel", [0x3F800000, 0x3F800001, 0x00800000, 0x00800001],
                [0xBF7FFFFF, 0xBF800000, 0x807FFFFF, 0x80800000])

    # alignment beyond the significand, with sticky bits
    for label, low, high in (("align_24", 24, 29), ("align_48", 47, 51), ("align_far", 51, 254)):
        n = 2500
        exponent_a = rng.integers(low + 1, 255, n)
        distance = np.minimum(rng.integers(low, high + 1, n), exponent_a)
        fraction = frac(n)
        fraction[: n // 4] = 0
        fraction[n // 4: n // 2] |= 1
        b = pack32(sign(n), exponent_a - distance, fraction)
        a = pack32(sign(n), exponent_a, frac(n))
        vectors.add(label, a, b)
        vectors.add(label, b, a)

    # seeded random operands
    full, close, near, shift, tiny = split(random_count, (0.3, 0.3, 0.1, 0.2, 0.1))
    vectors.add("random_full", rng.integers(0, 1 << 32, full, dtype=np.uint32),
                rng.integers(0, 1 << 32, full, dtype=np.uint32))
    exponent_a = rng.integers(0, 255, close)
    vectors.add("random_close", pack32(sign(close), exponent_a, frac(close)),
                pack32(sign(close), np.clip(exponent_a + rng.integers(-3, 4, close), 0, 254), frac(close)))
    a = pack32(sign(near), rng.integers(0, 255, near), frac(near))
    delta = rng.integers(0, 1 << 12, near, dtype=np.uint32)
    b = np.where((a & 0x7FFFFFFF) > delta, a - delta, a + delta) ^ 0x80000000
    vectors.add("random_near", a, b)
    exponent_a = rng.integers(0, 255, shift)
    vectors.add("random_shift", pack32(sign(shift), exponent_a, frac(shift)),
                pack32(sign(shift), np.clip(exponent_a - rng.integers(0, 61, shift), 0, 254), frac(shift)))
    vectors.add("random_tiny", pack32(sign(tiny), rng.integers(0, 5, tiny), frac(tiny)),
                pack32(sign(tiny), rng.integers(0, 5, tiny), frac(tiny)))

    ids, a, b = vectors.arrays()
    with np.errstate(all="ignore"):
        expected = canonical32(f32(a) + f32(b))
    return vectors, ids, a, b, expected, ties


# FP32 and BF16 multipliers

def multiplier_vectors(rng, random_count, bf16):
    module = "fsh_bf16_mul" if bf16 else "fsh_fp32_mul"
    vectors = VectorSet(module)
    frac_bits = 7 if bf16 else 23
    pack = pack16 if bf16 else pack32
    sign_bit = 15 if bf16 else 31
    widen = bf16_to_f32 if bf16 else f32

    def frac(n, low=0):
        return rng.integers(low, 1 << frac_bits, n, dtype=np.uint32)

    def sign(n):
        return rng.integers(0, 2, n, dtype=np.uint32)

    def exact_product(a, b):
        return widen(a).astype(np.float64) * widen(b).astype(np.float64)

    def rounded_product(a, b):
        with np.errstate(all="ignore"):
            return widen(a) * widen(b)

    vectors.add("special_grid", *grid_pairs(BF16_GRID if bf16 else FP32_GRID))

    # signed zeros
    zeros = np.array([0, 1 << sign_bit], np.uint32)
    finite = pack(sign(2000), rng.integers(0, 255, 2000), frac(2000))
    vectors.add("signed_zero", np.repeat(zeros, 1000), finite)
    vectors.add("signed_zero", finite, np.repeat(zeros, 1000))
    vectors.add("signed_zero", np.repeat(zeros, 2), np.tile(zeros, 2))

    # subnormal operands
    n = 3000
    vectors.add("subnormal_in", pack(sign(n), 0, frac(n, 1)), pack(sign(n), rng.integers(100, 255, n), frac(n)))
    vectors.add("subnormal_in", pack(sign(n), rng.integers(100, 255, n), frac(n)), pack(sign(n), 0, frac(n, 1)))

    # subnormal results from normal operands
    exponent_a = rng.integers(1, 127, n)
    exponent_b = np.clip(127 - exponent_a + rng.integers(-24, 1, n), 1, 254)
    vectors.add("subnormal_out", pack(sign(n), exponent_a, frac(n)), pack(sign(n), exponent_b, frac(n)))

    # products underflowing to zero, including the halfway case
    exponent_a = rng.integers(0, 127, n)
    exponent_b = np.clip(127 - exponent_a + rng.integers(-40, -22, n), 0, 254)
    vectors.add("underflow_zero", pack(sign(n), exponent_a, frac(n)), pack(sign(n), exponent_b, frac(n)))
    vectors.add("underflow_zero", pack(sign(n), 0, frac(n, 1)), pack(sign(n), 0, frac(n, 1)))
    if bf16:
        vectors.add("underflow_zero", [0x0001, 0x0001, 0x0001, 0x8001, 0x0001, 0x0003],
                    [0x3F00, 0x3F01, 0x3EFF, 0x3F00, 0x3E80, 0x3E80])
    else:
        vectors.add("underflow_zero", [0x00000001, 0x00000001, 0x00000001, 0x80000001, 0x00000001, 0x00000003],
                    [0x3F000000, 0x3F000001, 0x3EFFFFFF, 0x3F000000, 0x3E800000, 0x3E800000])

    # results that round up to the smallest normal
    if bf16:
        # Products have at most 16 significant bits, so none can round up to
        # the smallest normal. Exercise the values just below it instead.
        exponent_a = rng.integers(1, 254, n)
        exponent_b = np.clip(126 - exponent_a + rng.integers(-1, 1, n), 0, 254)
        vectors.add("near_normal", pack(sign(n), exponent_a, frac(n)), pack(sign(n), exponent_b, frac(n)))
    else:
        n = 20000
        a = pack(sign(n), rng.integers(60, 190, n), frac(n))
        with np.errstate(all="ignore"):
            b = (np.float32(FP32_MIN_NORMAL) / np.abs(f32(a))).view(np.uint32)
        b = (b.astype(np.int64) + rng.integers(-2, 3, n)).astype(np.uint32) | (sign(n) << 31)
        exact = exact_product(a, b)
        result = rounded_product(a, b)
        hit = (np.abs(exact) < FP32_MIN_NORMAL) & (np.abs(result) == np.float32(FP32_MIN_NORMAL))
        vectors.add("round_to_normal", a[hit], b[hit])
        vectors.add("round_to_normal", [0x3F800001, 0x007FFFFF, 0x3F800001], [0x007FFFFF, 0x3F800001, 0x807FFFFF])

    # infinities
    finite = pack(sign(1000), rng.integers(0, 255, 1000), frac(1000, 1))
    infinity = np.array([0xFF << (sign_bit - 8), (0x1FF << (sign_bit - 8))] * 500, np.uint32)
    vectors.add("infinity", infinity, finite)
    vectors.add("infinity", finite, infinity)
    vectors.add("infinity", infinity[:4], np.roll(infinity[:4], 1))

    # NaN inputs and invalid products
    if bf16:
        nans = np.concatenate([[0x7F81, 0x7FC0, 0x7FC1, 0x7FFF, 0xFF81, 0xFFC0, 0xFFFF],
                               pack(sign(400), 0xFF, frac(400, 1))]).astype(np.uint32)
    else:
        nans = np.concatenate([FP32_NANS, pack(sign(400), 0xFF, frac(400, 1))]).astype(np.uint32)
    other = pack(sign(nans.size), rng.integers(0, 256, nans.size), frac(nans.size))
    vectors.add("nan", nans, other)
    vectors.add("nan", other, nans)
    vectors.add("nan", zeros.repeat(2), infinity[:4])
    vectors.add("nan", infinity[:4], zeros.repeat(2))

    # overflow
    exponent_a = rng.integers(127, 255, n)
    exponent_b = np.clip(254 + 127 - exponent_a + rng.integers(-1, 4, n), 0, 254)
    vectors.add("overflow", pack(sign(n), exponent_a, frac(n)), pack(sign(n), exponent_b, frac(n)))
    if bf16:
        vectors.add("overflow", [0x7F7F, 0x7F7F, 0x7F7F, 0xFF7F, 0x7F00], [0x4000, 0x3F81, 0x3F80, 0x7F7F, 0x4000])
    else:
        vectors.add("overflow", [0x7F7FFFFF, 0x7F7FFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000],
                    [0x40000000, 0x3F800001, 0x3F800000, 0x7F7FFFFF, 0x40000000])

    # rounding ties, kept only where the exact product is halfway
    candidates = []
    sig_bits = frac_bits + 1
    if not bf16:
        # normal products whose lowest set bit is the round bit
        n = 20000
        low_a = rng.integers(0, 23, n)
        low_b = np.clip(rng.integers(22, 24, n) - low_a, 0, 23)
        sig_a = (rng.integers(1 << 23, 1 << 24, n, dtype=np.int64) >> (low_a + 1) << (low_a + 1)) | (1 << low_a)
        sig_b = (rng.integers(1 << 23, 1 << 24, n, dtype=np.int64) >> (low_b + 1) << (low_b + 1)) | (1 << low_b)
        exponent_a = rng.integers(64, 190, n)
        exponent_b = rng.integers(64, 190, n)
        candidates.append((pack(sign(n), exponent_a, sig_a), pack(sign(n), exponent_b, sig_b)))
    # A normal operand whose lowest set bit lands just below the smallest
    # subnormal after scaling by b = 2^-power is an exact tie.
    n = 20000
    low = rng.integers(0, sig_bits, n)
    sig = (rng.integers(1 << frac_bits, 1 << sig_bits, n, dtype=np.int64) >> (low + 1) << (low + 1)) | (1 << low)
    exponent_a = rng.integers(1, 111 if bf16 else 121, n)
    power = exponent_a + low + (23 - frac_bits)
    subnormal_power = 126 + frac_bits
    power_of_two = np.where(power <= 126, pack(0, 127 - power, 0),
                            np.left_shift(1, np.clip(subnormal_power - power, 0, frac_bits - 1)))
    candidates.append((pack(sign(n), exponent_a, sig), power_of_two | (sign(n) << sign_bit)))
    # subnormals times 0.5, 1.5 and 0.25
    sub = pack(sign(n), 0, frac(n, 1))
    half = np.array([0x3F00, 0x3FC0, 0x3E80] if bf16 else [0x3F000000, 0x3FC00000, 0x3E800000], np.uint32)
    candidates.append((sub, half[rng.integers(0, 3, n)]))
    a = np.concatenate([c[0] for c in candidates]).astype(np.uint32)
    b = np.concatenate([c[1] for c in candidates]).astype(np.uint32)
    ties = add_ties(vectors, a, b, exact_product(a, b), rounded_product(a, b))

    # seeded random operands
    full, in_range, near_underflow, near_overflow, subnormal = split(
        random_count, (0.3, 0.25, 0.25, 0.1, 0.1) if bf16 else (0.3, 0.35, 0.15, 0.1, 0.1))
    width = 16 if bf16 else 32
    vectors.add("random_full", rng.integers(0, 1 << width, full, dtype=np.uint32),
                rng.integers(0, 1 << width, full, dtype=np.uint32))
    for label, count, low, high in (("random_in_range", in_range, 1, 254),
                                    ("random_near_underflow", near_underflow, -30, 3),
                                    ("random_near_overflow", near_overflow, 250, 258)):
        target = rng.integers(low, high + 1, count)
        exponent_a = rng.integers(np.clip(target - 127, 0, 254), np.clip(target + 127, 1, 254) + 1)
        exponent_b = np.clip(target + 127 - exponent_a, 0, 254)
        vectors.add(label, pack(sign(count), exponent_a, frac(count)), pack(sign(count), exponent_b, frac(count)))
    vectors.add("random_subnormal", pack(sign(subnormal), 0, frac(subnormal)),
                pack(sign(subnormal), rng.integers(0, 255, subnormal), frac(subnormal)))

    ids, a, b = vectors.arrays()
    expected = canonical32(rounded_product(a, b))
    return vectors, ids, a, b, expected, ties


# FP32 by unsigned byte

def code_multiplier_vectors(rng, random_count):
    vectors = VectorSet("fsh_fp32_u8_mul")
    codes = np.arange(256, dtype=np.uint32)

    def frac(n, low=0):
        return rng.integers(low, 1 << 23, n, dtype=np.uint32)

    def sign(n):
        return rng.integers(0, 2, n, dtype=np.uint32)

    def code(n, low=0):
        return rng.integers(low, 256, n, dtype=np.uint32)

    def exact_product(a, b):
        return f32(a).astype(np.float64) * b.astype(np.float64)

    def rounded_product(a, b):
        with np.errstate(all="ignore"):
            return f32(a) * b.astype(np.float32)

    # every code against the special operands, and 1 and 0 against random ones
    grid = np.array(FP32_GRID, dtype=np.uint32)
    vectors.add("code_grid", np.repeat(grid, codes.size), np.tile(codes, grid.size))
    n = 20000
    finite = pack32(sign(n), rng.integers(0, 255, n), frac(n))
    vectors.add("code_one", finite, np.ones(n, np.uint32))
    vectors.add("code_zero", finite[:2000], np.zeros(2000, np.uint32))

    # every code against random scales of every exponent
    n = 256 * 64
    vectors.add("every_code", pack32(sign(n), rng.integers(1, 255, n), frac(n)), np.tile(codes, 64))

    # subnormal scales, whose products may stay subnormal or become normal
    n = 10000
    vectors.add("subnormal_in", pack32(sign(n), 0, frac(n, 1)), code(n, 1))

    # infinities and NaN scales against every code, 0 included
    infinity = np.array([0x7F800000, 0xFF800000], np.uint32)
    vectors.add("infinity", np.repeat(infinity, codes.size), np.tile(codes, 2))
    nans = np.concatenate([FP32_NANS, pack32(sign(400), 0xFF, frac(400, 1))]).astype(np.uint32)
    vectors.add("nan", nans, code(nans.size))

    # overflow near the largest finite value
    n = 10000
    vectors.add("overflow", pack32(sign(n), rng.integers(246, 255, n), frac(n)), code(n, 1))

    # rounding ties, kept only where the exact product is halfway
    n = 100000
    low = rng.integers(0, 24, n)
    sig = (rng.integers(1 << 23, 1 << 24, n, dtype=np.int64) >> (low + 1) << (low + 1)) | (1 << low)
    a = pack32(sign(n), rng.integers(1, 240, n), sig)
    b = code(n, 1) | 1
    ties = add_ties(vectors, a, b, exact_product(a, b), rounded_product(a, b))

    # seeded random operands
    full, in_range = split(random_count, (0.5, 0.5))
    vectors.add("random_full", rng.integers(0, 1 << 32, full, dtype=np.uint32), code(full))
    vectors.add("random_in_range", pack32(sign(in_range), rng.integers(1, 247, in_range), frac(in_range)),
                code(in_range))

    ids, a, b = vectors.arrays()
    expected = canonical32(rounded_product(a, b))
    return vectors, ids, a, b, expected, ties


# Converters

def categorize(labels, masks, default):
    ids = np.full(masks[0].size, len(labels), np.uint32)
    for index in range(len(labels) - 1, -1, -1):
        ids[masks[index]] = index
    return labels + [default], ids


def fp16_vectors():
    vectors = VectorSet("fsh_fp16_to_fp32")
    x = np.arange(1 << 16, dtype=np.uint32)
    exponent = (x >> 10) & 0x1F
    fraction = x & 0x3FF
    labels, ids = categorize(["nan", "infinity", "signed_zero", "subnormal"],
                             [(exponent == 31) & (fraction != 0), (exponent == 31) & (fraction == 0),
                              (exponent == 0) & (fraction == 0), (exponent == 0)], "normal")
    expected = canonical32(x.astype(np.uint16).view(np.float16).astype(np.float32))
    return labels, ids, x, np.zeros_like(x), expected


def bf16_vectors():
    x = np.arange(1 << 16, dtype=np.uint32)
    exponent = (x >> 7) & 0xFF
    fraction = x & 0x7F
    labels, ids = categorize(["nan", "infinity", "signed_zero", "subnormal"],
                             [(exponent == 255) & (fraction != 0), (exponent == 255) & (fraction == 0),
                              (exponent == 0) & (fraction == 0), (exponent == 0)], "normal")
    expected = canonical32(bf16_to_f32(x))
    return labels, ids, x, np.zeros_like(x), expected


def round_bf16_reference(x):
    """Integer round-to-nearest-even, used to cross-check ml_dtypes."""
    nan = ((x >> 23) & 0xFF == 0xFF) & ((x & 0x7FFFFF) != 0)
    up = ((x >> 15) & 1).astype(bool) & (((x & 0x7FFF) != 0) | ((x >> 16) & 1).astype(bool))
    return np.where(nan, BF16_QNAN, (x >> 16) + up).astype(np.uint32)


def narrow_vectors(rng, random_count):
    high = np.arange(1 << 16, dtype=np.uint32)
    low = np.array([0x0000, 0x0001, 0x7FFF, 0x8000, 0x8001, 0xFFFF], np.uint32)
    x = np.concatenate([(np.repeat(high, low.size) << 16) | np.tile(low, high.size),
                        rng.integers(0, 1 << 32, random_count, dtype=np.uint32)])
    exponent = (x >> 23) & 0xFF
    fraction = x & 0x7FFFFF
    with np.errstate(invalid="ignore"):
        result = x.view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.uint32)
    nan = (exponent == 255) & (fraction != 0)
    result[nan] = BF16_QNAN
    reference = round_bf16_reference(x)
    if np.any(reference != result):
        sys.exit("fsh_fp32_to_bf16: ml_dtypes and the integer reference disagree")
    result_exponent = (result >> 7) & 0xFF
    labels, ids = categorize(
        ["nan", "infinity", "overflow", "round_to_normal", "signed_zero", "subnormal", "tie_even", "tie_odd"],
        [nan, (exponent == 255) & (fraction == 0), (exponent < 255) & (result_exponent == 255),
         (exponent == 0) & (result_exponent != 0), (exponent == 0) & (fraction == 0), exponent == 0,
         ((x & 0x1FFFF) == 0x08000), ((x & 0x1FFFF) == 0x18000)], "normal")
    return labels, ids, x, np.zeros_like(x), result


def write(out, module, labels, ids, a, b, expected):
    with open(out / f"{module}.classes", "w") as handle:
        handle.write("".join(f"{label}\n" for label in labels))
    lines = [f"{c:02x} {x:08x} {y:08x} {e:08x}\n"
             for c, x, y, e in zip(ids.tolist(), a.tolist(), b.tolist(), expected.tolist())]
    with open(out / f"{module}.vec", "w") as handle:
        handle.write("".join(lines))
    counts = np.bincount(ids, minlength=len(labels))
    empty = [label for label, count in zip(labels, counts) if count == 0]
    print(f"fp vectors: {module:18s} {len(lines):8d} vectors in {len(labels)} classes", flush=True)
    if empty:
        sys.exit(f"{module}: empty classes {empty}")


def self_check():
    """Stop if NumPy flushes subnormals or rounds other than to nearest even."""
    cases = [
        (f32([0x00000001]) + f32([0x00000001]), 0x00000002),
        (f32([0x00800000]) * f32([0x3F000000]), 0x00400000),
        (f32([0x3F800000]) + f32([0x33800000]), 0x3F800000),
        (f32([0x3F800001]) + f32([0x33800000]), 0x3F800002),
        (f32([0x3F800001]) * f32([0x007FFFFF]), 0x00800000),
    ]
    for value, bits in cases:
        if value.view(np.uint32)[0] != bits:
            sys.exit(f"fp vectors: NumPy self-check failed, expected {bits:08x}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--random", type=int, default=200000, help="random vectors per two-input module")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    self_check()
    rng = np.random.default_rng(args.seed)

    vectors, ids, a, b, expected, ties = adder_vectors(rng, args.random)
    write(args.out, vectors.module, vectors.classes, ids, a, b, expected)
    print(f"fp vectors: fsh_fp32_add       ties {ties[0]} even, {ties[1]} odd", flush=True)
    for bf16 in (False, True):
        vectors, ids, a, b, expected, ties = multiplier_vectors(rng, args.random, bf16)
        write(args.out, vectors.module, vectors.classes, ids, a, b, expected)
        print(f"fp vectors: {vectors.module:18s} ties {ties[0]} even, {ties[1]} odd", flush=True)
    write(args.out, "fsh_fp16_to_fp32", *fp16_vectors())
    write(args.out, "fsh_bf16_to_fp32", *bf16_vectors())
    write(args.out, "fsh_fp32_to_bf16", *narrow_vectors(rng, args.random))
    vectors, ids, a, b, expected, ties = code_multiplier_vectors(rng, args.random)
    write(args.out, vectors.module, vectors.classes, ids, a, b, expected)
    print(f"fp vectors: {vectors.module:18s} ties {ties[0]} even, {ties[1]} odd", flush=True)


if __name__ == "__main__":
    main()
