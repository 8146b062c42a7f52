#!/usr/bin/env python3
"""Dequantizer rows and expected lanes from NumPy and ml_dtypes."""

import argparse
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

FP32, FP16, BF16, INT8, INT4, FP8_E4M3, FP8_E5M2 = range(7)
FORMAT_NAMES = ["FP32", "FP16", "BF16", "INT8", "INT4", "FP8 E4M3", "FP8 E5M2"]
FP8_FORMATS = (FP8_E4M3, FP8_E5M2)
FP8_TYPES = {FP8_E4M3: ml_dtypes.float8_e4m3fn, FP8_E5M2: ml_dtypes.float8_e5m2}
END_RECORD = 0xFF

LANES = 64
DIM_STEP = 16
D_MAX = 256
FP32_QNAN = 0x7FC00000
FP32_MAX = 0x7F7FFFFF
BATCHES = 16
CROSS_CHECK_RATE = 1e-3
GRANULES = 4
GRANULES_GIVEN = 1 << 31

# Scale and bias classes, named in the testbench's messages
CLASS_NAMES = ["special", "random", "moderate", "subnormal", "tiny", "huge", "overflow",
               "short", "cancel", "tie", "near", "float"]
(SPECIAL, RANDOM, MODERATE, SUBNORMAL, TINY, HUGE, OVERFLOW, SHORT, CANCEL, TIE, NEAR,
 FLOAT) = range(len(CLASS_NAMES))

FP32_SPECIALS = np.array([
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
    0x7F800001, 0x7FBFFFFF, 0x7FC00001, 0xFFFFFFFF, 0xFF800001, 0x7F7FFFFF,
    0xFF7FFFFF, 0x7F7FFFFE, 0x00800000, 0x80800000, 0x00000001, 0x80000001,
    0x007FFFFF, 0x807FFFFF, 0x00400000, 0x3F800000, 0xBF800000, 0x3F800001,
    0x33800000, 0x4B800000, 0x7F000000, 0x3F000000, 0x00800001,
], dtype=np.uint32)
FP16_SPECIALS = [0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x0400, 0x7BFF, 0xFBFF, 0x7C00,
                 0xFC00, 0x7C01, 0x7E00, 0xFE00, 0xFFFF]
BF16_SPECIALS = [0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x0080, 0x7F7F, 0xFF7F, 0x7F80,
                 0xFF80, 0x7F81, 0x7FC0, 0xFFC0, 0xFFFF]
FP8_SPECIALS = {
    FP8_E4M3: [0x00, 0x80, 0x01, 0x81, 0x07, 0x87, 0x08, 0x88, 0x7E, 0xFE, 0x7F, 0xFF, 0x38],
    FP8_E5M2: [0x00, 0x80, 0x01, 0x81, 0x03, 0x83, 0x04, 0x84, 0x7B, 0xFB, 0x7C, 0xFC, 0x7D,
               0x7E, 0x7F, 0xFD, 0xFE, 0xFF, 0x3C],
}


def f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def bits32(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def canonical(bits):
    bits = np.array(bits, dtype=np.uint32)
    bits[((bits & 0x7F800000) == 0x7F800000) & ((bits & 0x007FFFFF) != 0)] = FP32_QNAN
    return bits


def row_size(fmt, dim):
    return {FP32: 4 * dim, FP16: 2 * dim, BF16: 2 * dim, INT8: dim + 8, INT4: dim // 2 + 8,
            FP8_E4M3: dim, FP8_E5M2: dim}[fmt]


def check_host():
    """Stop when the host flushes subnormals, which would spoil every expected value."""
    tiny = f32(np.array([1], dtype=np.uint32))
    with np.errstate(all="ignore"):
        if bits32(tiny * np.float32(3.0))[0] != 3 or bits32(tiny + tiny)[0] != 2:
            sys.exit("deq_vectors: subnormals are flushed on this host")


def exact_value(bits):
    """Fraction of a finite FP32 encoding."""
    bits = int(bits)
    exponent = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    value = Fraction(mantissa, 1 << 23) * Fraction(2) ** -126 if exponent == 0 else \
        Fraction((1 << 23) | mantissa, 1 << 23) * Fraction(2) ** (exponent - 127)
    return -value if bits >> 31 else value


def round_fp32(value, zero_sign):
    """Round a Fraction to FP32 by round-to-nearest-even, subnormals kept."""
    if value == 0:
        return zero_sign << 31
    sign = int(value < 0)
    value = abs(value)
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exponent > value:
        exponent -= 1
    exponent = max(exponent, -126)
    scaled = value / Fraction(2) ** (exponent - 23)
    mantissa = scaled.numerator // scaled.denominator
    rest = scaled - mantissa
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and mantissa % 2):
        mantissa += 1
    if mantissa == 1 << 24:
        mantissa >>= 1
        exponent += 1
    if exponent > 127:
        return sign << 31 | 0x7F800000
    if mantissa < 1 << 23:
        return sign << 31 | mantissa
    return sign << 31 | (exponent + 127) << 23 | (mantissa - (1 << 23))


def cross_check(scales, biases, codes, expected, rng, samples):
    """Recompute finite lanes with exact rationals, so NumPy's float32 rounding is checked too."""
    finite = lambda bits: (int(bits) & 0x7F800000) != 0x7F800000
    rows = rng.integers(0, codes.shape[0], samples)
    lanes = rng.integers(0, codes.shape[1], samples)
    checked = 0
    for row, lane in zip(rows, lanes):
        scale, bias, code = int(scales[row]), int(biases[row]), int(codes[row, lane])
        if not (finite(scale) and finite(bias)):
            continue
        product = round_fp32(exact_value(scale) * code, scale >> 31)
        if not finite(product):
            continue
        both_negative = int(product >> 31 and bias >> 31)
        total = round_fp32(exact_value(product) + exact_value(bias), both_negative)
        if total != int(expected[row, lane]):
            sys.exit(f"deq_vectors: NumPy gives {int(expected[row, lane]):08x} for code {code} "
                     f"scale {scale:08x} bias {bias:08x}, exact rounding {total:08x}")
        checked += 1
    return checked


def ties(exact, rounded):
    """Exact float64 values that lie halfway between two float32 neighbours."""
    with np.errstate(all="ignore"):
        wide = rounded.astype(np.float64)
        direction = np.where(exact > wide, np.inf, -np.inf).astype(np.float32)
        gap = np.abs(np.nextafter(rounded, direction).astype(np.float64) - wide)
        error = np.abs(exact - wide)
    return np.isfinite(rounded) & (error != 0) & (2 * error == gap)


class Generator:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)
        self.counts = {name: 0 for name in (
            "product ties", "sum ties", "product overflow", "sum overflow", "nan results",
            "subnormal results", "zero results", "negative zero results", "infinite results")}
        self.scale_classes = np.zeros(len(CLASS_NAMES), dtype=np.int64)
        self.bias_classes = np.zeros(len(CLASS_NAMES), dtype=np.int64)
        self.exact_checked = 0

    # Random FP32 encodings of one class each
    def encodings(self, classes):
        count = classes.size
        rng = self.rng
        sign = rng.integers(0, 2, count, dtype=np.uint32) << 31
        mantissa = rng.integers(0, 1 << 23, count, dtype=np.uint32)
        out = rng.integers(0, 1 << 32, count, dtype=np.uint64).astype(np.uint32)
        pick = classes == SPECIAL
        out[pick] = rng.choice(FP32_SPECIALS, int(pick.sum()))
        for cls, low, high in ((MODERATE, 96, 161), (TINY, 1, 25), (HUGE, 230, 255)):
            pick = classes == cls
            exponent = rng.integers(low, high, count, dtype=np.uint32)
            out[pick] = (sign | exponent << 23 | mantissa)[pick]
        pick = classes == SUBNORMAL
        out[pick] = (sign | np.maximum(mantissa >> rng.integers(0, 23, count, dtype=np.uint32), 1))[pick]
        pick = classes == SHORT
        exponent = rng.integers(100, 135, count, dtype=np.uint32)
        out[pick] = (sign | exponent << 23 | (mantissa & 0x780000))[pick]
        pick = classes == OVERFLOW
        divisor = rng.integers(1, 256, count).astype(np.float64)
        edge = bits32((np.float64(f32(np.uint32(FP32_MAX))) / divisor).astype(np.float32))
        offset = rng.integers(-2, 3, count).astype(np.int64)
        out[pick] = (sign | (edge.astype(np.int64) + offset).astype(np.uint32))[pick]
        return out

    def draw_classes(self, count, weights):
        names = list(weights)
        p = np.array([weights[n] for n in names], dtype=np.float64)
        return np.array(names)[self.rng.choice(len(names), count, p=p / p.sum())]

    # Scales and biases of quantized rows, some biases aimed at one code of the row
    def scale_bias(self, count, top):
        scale_classes = self.draw_classes(count, {
            SPECIAL: 10, RANDOM: 15, MODERATE: 30, SUBNORMAL: 8, TINY: 7, HUGE: 10,
            OVERFLOW: 5, SHORT: 15})
        scales = self.encodings(scale_classes)
        bias_classes = self.draw_classes(count, {
            SPECIAL: 10, RANDOM: 10, MODERATE: 20, SUBNORMAL: 5, TINY: 3, HUGE: 5,
            OVERFLOW: 5, SHORT: 5, CANCEL: 10, TIE: 17, NEAR: 10})
        biases = self.encodings(np.where(bias_classes >= CANCEL, RANDOM, bias_classes))

        # Aim the bias at the product of one code
        code = self.rng.integers(1, top, count).astype(np.float32)
        with np.errstate(all="ignore"):
            product = f32(scales) * code
            gap = np.abs(np.nextafter(product, np.float32(np.inf)) - product)
            half = (gap / np.float32(2)).astype(np.float32)
            odd = (2 * self.rng.integers(0, 4, count) + 1).astype(np.float32)
            nudge = self.rng.integers(-3, 4, count).astype(np.float32)
            cancel = -product + nudge * f32(np.ones(count, dtype=np.uint32))
            tie = np.where(self.rng.random(count) < 0.5, 1, -1).astype(np.float32) * half * odd
            near = product * (self.rng.random(count) * 3 - 1.5).astype(np.float32)
        aimed = {CANCEL: cancel, TIE: tie, NEAR: near}
        for cls, values in aimed.items():
            pick = (bias_classes == cls) & np.isfinite(values)
            biases[pick] = bits32(values)[pick]
        np.add.at(self.scale_classes, scale_classes, 1)
        np.add.at(self.bias_classes, bias_classes, 1)
        return scales, biases, scale_classes, bias_classes

    def dequantize(self, scales, biases, codes):
        """Expected lanes fp32(fp32(scale * q) + bias), with the events they cover counted."""
        q = codes.astype(np.float32)
        scale = f32(scales)[:, None]
        bias = f32(biases)[:, None]
        with np.errstate(all="ignore"):
            product = scale * q
            total = product + bias
            exact_product = scale.astype(np.float64) * q.astype(np.float64)
            exact_total = product.astype(np.float64) + bias.astype(np.float64)
        finite_product = np.isfinite(scale) & np.isfinite(q)
        finite_total = np.isfinite(product) & np.isfinite(bias)
        counts = self.counts
        counts["product ties"] += int(ties(exact_product, product).sum())
        counts["sum ties"] += int((ties(exact_total, total) & finite_total).sum())
        counts["product overflow"] += int((np.isinf(product) & finite_product).sum())
        counts["sum overflow"] += int((np.isinf(total) & finite_total).sum())
        counts["nan results"] += int(np.isnan(total).sum())
        counts["infinite results"] += int(np.isinf(total).sum())
        counts["subnormal results"] += int(((total != 0) & (np.abs(total) < np.float32(2.0**-126))).sum())
        counts["zero results"] += int((total == 0).sum())
        counts["negative zero results"] += int(((total == 0) & np.signbit(total)).sum())
        expected = canonical(bits32(total))
        samples = self.rng.binomial(codes.size, CROSS_CHECK_RATE)
        self.exact_checked += cross_check(scales, biases, codes, expected, self.rng, samples)
        return expected


class Rows:
    """Rows of one format and one D, with header, image and expected lanes."""

    def __init__(self, fmt, dim, images, expected, scales=None, biases=None, classes=None,
                 granules=None):
        count = images.shape[0]
        zeros = np.zeros(count, dtype=np.uint32)
        scales = zeros if scales is None else scales
        biases = zeros if biases is None else biases
        classes = np.full(count, FLOAT | FLOAT << 4, dtype=np.uint32) if classes is None else classes
        placement = zeros if granules is None else granule_word(granules)
        header = np.stack([
            np.full(count, fmt | (dim // DIM_STEP - 1) << 8, dtype=np.uint32) | classes.astype(np.uint32) << 16,
            scales, biases, placement], axis=1).astype(">u4").view(np.uint8)
        self.records = np.concatenate(
            [header, images.astype(np.uint8), expected.astype(">u4").view(np.uint8)], axis=1)
        assert images.shape[1] == row_size(fmt, dim)


def granule_word(granules):
    """Header word that fixes the granule of every chunk, two bits a chunk."""
    granules = np.asarray(granules, dtype=np.uint32)
    word = np.full(granules.shape[0], GRANULES_GIVEN, dtype=np.uint32)
    for chunk in range(granules.shape[1]):
        word |= granules[:, chunk] << (2 * chunk)
    return word


def quantized_image(codes, scales, biases, fmt):
    if fmt == INT4:
        codes = codes[:, 0::2] | codes[:, 1::2] << 4
    tail = np.stack([scales, biases], axis=1).astype("<u4").view(np.uint8)
    return np.concatenate([codes.astype(np.uint8), tail], axis=1)


def int8_rows(gen, count):
    """Rows of D = 256, each a permutation of the 256 codes.

    Rows alternate between rotations of a permutation, which puts every code on
    every lane within 64 rows, and fresh random permutations.
    """
    base = gen.rng.permutation(256)
    shift = (np.arange(count)[:, None] + np.arange(D_MAX)[None, :]) % 256
    codes = base[shift]
    shuffled = gen.rng.random(count) < 0.5
    shuffled[:64] = False
    codes[shuffled] = gen.rng.permuted(codes[shuffled], axis=1)
    scales, biases, scale_classes, bias_classes = gen.scale_bias(count, 256)
    expected = gen.dequantize(scales, biases, codes)
    classes = scale_classes | bias_classes << 4
    return Rows(INT8, D_MAX, quantized_image(codes, scales, biases, INT8), expected,
                scales, biases, classes)


def int8_partial_row(gen, dim):
    """One row of random codes at a D that may leave the last chunk partial."""
    codes = gen.rng.integers(0, 256, (1, dim))
    scales, biases, scale_classes, bias_classes = gen.scale_bias(1, 256)
    expected = gen.dequantize(scales, biases, codes)
    return Rows(INT8, dim, quantized_image(codes, scales, biases, INT8), expected,
                scales, biases, scale_classes | bias_classes << 4)


def int4_rows(gen, count, dim):
    """Rows holding the 16 codes in turn, rotated by one code from row to row."""
    base = gen.rng.permutation(16)
    start = gen.rng.integers(0, 16)
    shift = (start + np.arange(count)[:, None] + np.arange(dim)[None, :]) % 16
    codes = base[shift]
    scales, biases, scale_classes, bias_classes = gen.scale_bias(count, 16)
    expected = gen.dequantize(scales, biases, codes)
    classes = scale_classes | bias_classes << 4
    return Rows(INT4, dim, quantized_image(codes, scales, biases, INT4), expected,
                scales, biases, classes)


def half_rows(gen, fmt, codes, dim):
    """FP16 or BF16 rows, widened exactly with every NaN made canonical."""
    codes = codes.reshape(-1, dim).astype(np.uint16)
    if fmt == FP16:
        widened = codes.view(np.float16).astype(np.float32)
    else:
        widened = codes.view(ml_dtypes.bfloat16).astype(np.float32)
    expected = canonical(bits32(widened))
    return Rows(fmt, dim, codes.astype("<u2").view(np.uint8), expected)


def fp8_widen(fmt, codes):
    """FP8 codes widened by ml_dtypes, every NaN made canonical."""
    widened = np.asarray(codes, dtype=np.uint8).view(FP8_TYPES[fmt]).astype(np.float32)
    return canonical(bits32(widened))


def fp8_decode(fmt, code):
    """FP32 encoding of one FP8 code, decoded from its fields."""
    mantissa_bits, bias = (3, 7) if fmt == FP8_E4M3 else (2, 15)
    sign = code >> 7
    exponent = (code >> mantissa_bits) & ((1 << (7 - mantissa_bits)) - 1)
    mantissa = code & ((1 << mantissa_bits) - 1)
    top = (1 << (7 - mantissa_bits)) - 1
    if fmt == FP8_E4M3 and exponent == top and mantissa == (1 << mantissa_bits) - 1:
        return FP32_QNAN
    if fmt == FP8_E5M2 and exponent == top:
        return FP32_QNAN if mantissa else sign << 31 | 0x7F800000
    if exponent == 0:
        value = Fraction(mantissa, 1 << mantissa_bits) * Fraction(2) ** (1 - bias)
    else:
        value = Fraction((1 << mantissa_bits) + mantissa, 1 << mantissa_bits) * \
            Fraction(2) ** (exponent - bias)
    return round_fp32(-value if sign else value, sign)


def check_fp8_widening():
    """Stop unless ml_dtypes and the field decoding agree on every code."""
    codes = np.arange(256)
    for fmt in FP8_FORMATS:
        widened = fp8_widen(fmt, codes)
        for code in codes:
            decoded = fp8_decode(fmt, int(code))
            if int(widened[code]) != decoded:
                sys.exit(f"deq_vectors: {FORMAT_NAMES[fmt]} code {int(code):02x} widens to "
                         f"{int(widened[code]):08x} by ml_dtypes, {decoded:08x} by its fields")
        print(f"deq_vectors: {FORMAT_NAMES[fmt]}, ml_dtypes and the field decoding agree "
              f"on all 256 codes")


def fp8_rows(fmt, codes, granules=None):
    codes = np.asarray(codes, dtype=np.uint8)
    return Rows(fmt, codes.shape[1], codes, fp8_widen(fmt, codes), granules=granules)


def fp8_random_rows(gen, fmt, count, dim):
    """Rows of random codes with a share of special codes."""
    codes = gen.rng.integers(0, 256, (count, dim))
    special = gen.rng.random((count, dim)) < 0.2
    codes[special] = gen.rng.choice(FP8_SPECIALS[fmt], int(special.sum()))
    return fp8_rows(fmt, codes)


def fp32_rows(gen, count, dim):
    classes = gen.draw_classes(count * dim, {SPECIAL: 20, RANDOM: 40, MODERATE: 20,
                                             SUBNORMAL: 10, TINY: 5, HUGE: 5})
    values = gen.encodings(classes).reshape(count, dim)
    return Rows(FP32, dim, values.astype("<u4").view(np.uint8), canonical(values))


def random_dim(gen):
    return DIM_STEP * int(gen.rng.integers(1, D_MAX // DIM_STEP + 1))


def batch_rows(gen, batch, args):
    """One batch of rows of every format, a share of each."""
    share = lambda total: total // BATCHES + (1 if batch < total % BATCHES else 0)
    groups = [int8_rows(gen, share(args.int8_rows))]
    for _ in range(share(args.int8_partial_rows)):
        groups.append(int8_partial_row(gen, random_dim(gen)))

    # INT4, FP32 and FP8 rows of random D, grouped by D
    for fmt, total in ((INT4, args.int4_rows), (FP32, args.fp32_rows), (FP8_E4M3, args.fp8_rows),
                       (FP8_E5M2, args.fp8_rows)):
        dims = np.array([random_dim(gen) for _ in range(share(total))])
        dims[: min(4, dims.size)] = D_MAX
        for dim in np.unique(dims):
            rows = int((dims == dim).sum())
            if fmt == INT4:
                groups.append(int4_rows(gen, rows, int(dim)))
            elif fmt == FP32:
                groups.append(fp32_rows(gen, rows, int(dim)))
            else:
                groups.append(fp8_random_rows(gen, fmt, rows, int(dim)))

    # Every FP16 and BF16 code once at D = 256, the codes spread over the batches
    for fmt in (FP16, BF16):
        codes = gen.codes[fmt][batch::BATCHES]
        groups.append(half_rows(gen, fmt, codes, D_MAX))
        specials = FP16_SPECIALS if fmt == FP16 else BF16_SPECIALS
        for _ in range(4):
            dim = random_dim(gen)
            pool = np.concatenate([gen.rng.integers(0, 65536, dim), specials])
            groups.append(half_rows(gen, fmt, gen.rng.choice(pool, dim), dim))

    return shuffled_segments(gen, groups)


def shuffled_segments(gen, groups):
    """Release the rows in segments of up to eight of one group, the segments shuffled."""
    segments = []
    for group in groups:
        records = group.records
        cut = 0
        while cut < records.shape[0]:
            length = int(gen.rng.integers(1, 9))
            segments.append(records[cut:cut + length])
            cut += length
    order = gen.rng.permutation(len(segments))
    return b"".join(segments[i].tobytes() for i in order), sum(g.records.shape[0] for g in groups)


def fp8_code_groups(gen, fmt):
    """Every code on every lane at every granule, then whole and partial rows.

    Row k of D = 64 holds code (k + l) mod 256 in lane l and sits at granule
    k / 256, so 1,024 rows cover each code, lane and granule once.
    """
    lanes = np.arange(LANES)
    rows = np.arange(GRANULES * 256)
    codes = (rows[:, None] + lanes[None, :]) % 256
    groups = [fp8_rows(fmt, codes, granules=(rows // 256)[:, None])]

    # Rotate the codes through the four chunks of D = 256 at random granules
    rows = np.arange(256)
    codes = (rows[:, None] + np.arange(D_MAX)[None, :]) % 256
    granules = gen.rng.integers(0, GRANULES, (rows.size, D_MAX // LANES))
    groups.append(fp8_rows(fmt, codes, granules=granules))

    # Random codes at every D, so last chunks are partial
    for dim in range(DIM_STEP, D_MAX + 1, DIM_STEP):
        groups.append(fp8_random_rows(gen, fmt, 4, dim))
    return groups


def write_fp8_codes(args):
    gen = Generator(args.seed)
    groups = []
    for fmt in FP8_FORMATS:
        groups += fp8_code_groups(gen, fmt)
    data, rows = shuffled_segments(gen, groups)
    with open(args.out, "wb") as out:
        out.write(data)
        out.write(np.array([END_RECORD, 0, 0, 0], dtype=">u4").tobytes())
    per_format = rows // len(FP8_FORMATS)
    print(f"deq_vectors: seed {args.seed}, {rows} FP8 rows, {per_format} of each encoding: "
          f"1024 rows of every code on every lane and granule, 256 rotated rows of D = 256 "
          f"and 4 random rows at each D")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--int8-rows", type=int, default=200000)
    parser.add_argument("--int8-partial-rows", type=int, default=2000)
    parser.add_argument("--int4-rows", type=int, default=20000)
    parser.add_argument("--fp32-rows", type=int, default=2000)
    parser.add_argument("--fp8-rows", type=int, default=1000, help="rows of each FP8 encoding")
    parser.add_argument("--fp8-codes", action="store_true",
                        help="write only the FP8 rows that put every code on every lane")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.int8_rows < 64 * BATCHES:
        sys.exit("deq_vectors: at least 1,024 INT8 rows are needed to put every code on every lane")

    check_host()
    check_fp8_widening()
    if args.fp8_codes:
        write_fp8_codes(args)
        return
    gen = Generator(args.seed)
    gen.codes = {fmt: gen.rng.permutation(65536) for fmt in (FP16, BF16)}
    rows = 0
    with open(args.out, "wb") as out:
        for batch in range(BATCHES):
            data, count = batch_rows(gen, batch, args)
            out.write(data)
            rows += count
            print(f"deq_vectors: batch {batch + 1} of {BATCHES}, {rows} rows", flush=True)
        out.write(np.array([END_RECORD, 0, 0, 0], dtype=">u4").tobytes())

    print(f"deq_vectors: seed {args.seed}, {rows} rows, {args.int8_rows} INT8 rows of D = 256, "
          f"{args.int8_partial_rows} INT8 and {args.int4_rows} INT4 rows of random D, "
          f"one (scale, bias) pair each, {args.fp8_rows} rows of each FP8 encoding")
    print("deq_vectors: scale classes " + ", ".join(
        f"{CLASS_NAMES[c]} {n}" for c, n in enumerate(gen.scale_classes) if n))
    print("deq_vectors: bias classes " + ", ".join(
        f"{CLASS_NAMES[c]} {n}" for c, n in enumerate(gen.bias_classes) if n))
    print("deq_vectors: quantized lanes with " + ", ".join(f"{name} {n}" for name, n in gen.counts.items()))
    print(f"deq_vectors: {gen.exact_checked} finite quantized lanes match exact rational rounding")
    missing = [name for name, n in gen.counts.items() if n == 0]
    if missing:
        sys.exit("deq_vectors: no quantized lane with " + ", ".join(missing))


if __name__ == "__main__":
    main()
