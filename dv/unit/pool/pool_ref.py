#!/usr/bin/env python3
"""Bags, rows and expected pooled chunks for the pooling unit testbench.

The expected values follow the Numerics section of the interface
specification: float32 arithmetic in index-list order, BF16 rounding by
ml_dtypes and the canonical NaN.
"""

import argparse
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

FP32, FP16, BF16, INT8, INT4, FP8_E4M3, FP8_E5M2 = range(7)
FORMAT_NAMES = ["FP32", "FP16", "BF16", "INT8", "INT4", "FP8_E4M3", "FP8_E5M2"]
FORMATS = len(FORMAT_NAMES)
FP8_TYPES = {FP8_E4M3: ml_dtypes.float8_e4m3fn, FP8_E5M2: ml_dtypes.float8_e5m2}
SUM, MEAN, WSUM = range(3)
MODE_NAMES = ["sum", "mean", "weighted"]
ERR_NONE, ERR_OFFSET, ERR_IDX_RANGE, ERR_RD = 0, 3, 4, 5

LANES = 64
DIM_STEP = 16
D_MAX = 256
FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
NEG_ZERO = 0x80000000

FP32_SPECIALS = np.array([
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
    0x7FC00000, 0xFFC00000, 0x7F800001, 0x7FBFFFFF, 0xFFFFFFFF, 0x3F800000,
    0x33800000, 0x4B800000,
], dtype=np.uint32)
FP16_SPECIALS = np.array([
    0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x83FF, 0x0400, 0x7BFF, 0xFBFF,
    0x7C00, 0xFC00, 0x7C01, 0x7E00, 0xFFFF, 0x3C00,
], dtype=np.uint16)
BF16_SPECIALS = np.array([
    0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x807F, 0x0080, 0x7F7F, 0xFF7F,
    0x7F80, 0xFF80, 0x7F81, 0x7FC0, 0xFFFF, 0x3F80,
], dtype=np.uint16)
FP8_SPECIALS = {
    FP8_E4M3: np.array([0x00, 0x80, 0x01, 0x81, 0x07, 0x87, 0x08, 0x7E, 0xFE, 0x7F, 0xFF, 0x38],
                       dtype=np.uint8),
    FP8_E5M2: np.array([0x00, 0x80, 0x01, 0x81, 0x03, 0x83, 0x04, 0x7B, 0xFB, 0x7C, 0xFC, 0x7D,
                        0x7E, 0x7F, 0xFD, 0xFE, 0xFF, 0x3C], dtype=np.uint8),
}
SCALE_SPECIALS = np.array([
    0x00000000, 0x80000000, 0x00000001, 0x00400000, 0x7F7FFFFF, 0x7F800000,
    0xFF800000, 0x7FC00000, 0xBF800000, 0x3F800000,
], dtype=np.uint32)


def f32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


def bits32(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def canonical(bits):
    """Replace every FP32 NaN by the canonical one."""
    bits = np.array(bits, dtype=np.uint32)
    nan = ((bits & 0x7F800000) == 0x7F800000) & ((bits & 0x007FFFFF) != 0)
    bits[nan] = FP32_QNAN
    return bits


def recip(length):
    """fp32(1/L), correctly rounded."""
    exact = Fraction(1, length)
    guess = np.float32(1.0 / length)
    candidates = [np.nextafter(guess, np.float32(0)), guess, np.nextafter(guess, np.float32(1))]
    best = min(candidates, key=lambda c: abs(Fraction(float(c)) - exact))
    return int(np.float32(best).view(np.uint32))


def row_size(fmt, dim):
    return {FP32: 4 * dim, FP16: 2 * dim, BF16: 2 * dim, INT8: dim + 8, INT4: dim // 2 + 8,
            FP8_E4M3: dim, FP8_E5M2: dim}[fmt]


class Generator:
    def __init__(self, seed, special_rate):
        self.rng = np.random.default_rng(seed)
        self.special_rate = special_rate
        self.lines = []
        self.sample = 0
        self.job = 0
        self.stats = {"bags": 0, "rows": 0, "chunks": 0, "empty": 0, "poisoned": 0}

    # Random element encodings of one row
    def sprinkle(self, values, specials):
        hit = self.rng.random(values.size) < self.special_rate
        values[hit] = self.rng.choice(specials, int(hit.sum()))
        return values

    def random_float(self, count):
        scale = np.exp2(self.rng.integers(-5, 6, count).astype(np.float64))
        return self.rng.standard_normal(count) * scale

    def random_raw(self, fmt, dim):
        if fmt == FP32:
            raw = bits32(self.random_float(dim).astype(np.float32))
            return self.sprinkle(raw, FP32_SPECIALS)
        if fmt == FP16:
            raw = self.random_float(dim).astype(np.float16).view(np.uint16).copy()
            return self.sprinkle(raw, FP16_SPECIALS)
        if fmt == BF16:
            raw = self.random_float(dim).astype(ml_dtypes.bfloat16).view(np.uint16).copy()
            return self.sprinkle(raw, BF16_SPECIALS)
        if fmt in FP8_TYPES:
            raw = self.random_float(dim).astype(FP8_TYPES[fmt]).view(np.uint8).copy()
            return self.sprinkle(raw, FP8_SPECIALS[fmt])
        if fmt == INT8:
            return self.rng.integers(0, 256, dim).astype(np.uint32)
        return self.rng.integers(0, 16, dim).astype(np.uint32)

    def random_bits32(self):
        return int(self.rng.integers(0, 2**32, dtype=np.uint64))

    def random_scale(self):
        if self.rng.random() < self.special_rate * 4:
            return int(self.rng.choice(SCALE_SPECIALS))
        value = np.float32(self.rng.standard_normal() * 2.0 ** self.rng.integers(-8, 1))
        return int(bits32(value))

    def random_weight(self):
        if self.rng.random() < self.special_rate * 4:
            return int(self.rng.choice(SCALE_SPECIALS))
        return int(bits32(np.float32(self.rng.standard_normal())))

    # Row image and dequantized values
    @staticmethod
    def row_bytes(fmt, raw, scale, bias):
        if fmt == FP32:
            return raw.astype("<u4").tobytes()
        if fmt in (FP16, BF16):
            return raw.astype("<u2").tobytes()
        if fmt in FP8_TYPES:
            return raw.astype(np.uint8).tobytes()
        tail = np.array([scale, bias], dtype="<u4").tobytes()
        if fmt == INT8:
            return raw.astype(np.uint8).tobytes() + tail
        packed = (raw[0::2] | (raw[1::2] << 4)).astype(np.uint8)
        return packed.tobytes() + tail

    @staticmethod
    def dequantize(fmt, raw, scale, bias):
        with np.errstate(all="ignore"):
            if fmt == FP32:
                values = f32(raw)
            elif fmt == FP16:
                values = raw.astype(np.uint16).view(np.float16).astype(np.float32)
            elif fmt == BF16:
                values = f32(raw.astype(np.uint32) << 16)
            elif fmt in FP8_TYPES:
                values = raw.astype(np.uint8).view(FP8_TYPES[fmt]).astype(np.float32)
            else:
                quant = raw.astype(np.float32)
                values = (quant * f32(scale)) + f32(bias)
        return canonical(bits32(values))

    @staticmethod
    def pool(mode, values, weights, reciprocal):
        with np.errstate(all="ignore"):
            terms = [f32(v) if mode != WSUM else f32(w) * f32(v) for v, w in zip(values, weights)]
            total = terms[0].astype(np.float32)
            for term in terms[1:]:
                total = (total + term).astype(np.float32)
            if mode == MEAN:
                total = total * f32(reciprocal)
            rounded = total.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
        rounded[np.isnan(total)] = BF16_QNAN
        return rounded

    # One bag with its rows and expected chunks
    def bag(self, meta, feature, fmt, mode, dim, rows, bag_poison=False, bag_err=ERR_NONE,
            raws=None, scales=None, biases=None, weights=None, row_poison=None, row_err=None):
        chunks = (dim + LANES - 1) // LANES
        reciprocal = recip(rows) if rows else self.random_bits32()
        self.lines.append(
            "bag {sample} {serial} {job} {last_sample} {last_feature} {dim} {out_bf16} "
            "{dense_first} {feature} {fmt} {mode} {rows} {poison} {err} {recip:08x}".format(
                **meta, dim=dim // DIM_STEP - 1, feature=feature, fmt=fmt, mode=mode, rows=rows,
                poison=int(bag_poison), err=bag_err, recip=reciprocal))
        values = []
        poisoned = bag_poison
        errors = [bag_err] if bag_poison else []
        for r in range(rows):
            raw = self.random_raw(fmt, dim) if raws is None else raws[r]
            quantized = fmt in (INT8, INT4)
            scale = (self.random_scale() if scales is None else scales[r]) if quantized else self.random_bits32()
            bias = (self.random_scale() if biases is None else biases[r]) if quantized else self.random_bits32()
            weight = (self.random_weight() if weights is None else weights[r]) if mode == WSUM else self.random_bits32()
            poison = bool(row_poison[r]) if row_poison is not None else False
            err = ERR_NONE
            if poison:
                err = row_err[r] if row_err is not None else ERR_IDX_RANGE
            image = self.row_bytes(fmt, raw, scale, bias)
            assert len(image) == row_size(fmt, dim)
            value = self.dequantize(fmt, raw, scale, bias)
            values.append((value, weight))
            if poison:
                poisoned = True
                errors.append(err)
            gran = int(self.rng.integers(0, 4))
            self.lines.append("row {} {} {:08x} {:08x} {:08x} {} {} {} {}".format(
                int(poison), err, weight, scale, bias, gran, len(image),
                image[::-1].hex(), value[::-1].astype(">u4").tobytes().hex()))
            self.stats["rows"] += 1
        if poisoned:
            pooled = np.full(dim, BF16_QNAN, dtype=np.uint16)
            self.stats["poisoned"] += 1
        elif rows == 0:
            pooled = np.zeros(dim, dtype=np.uint16)
        else:
            pooled = self.pool(mode, [v for v, _ in values], [w for _, w in values], reciprocal)
        if rows == 0:
            self.stats["empty"] += 1
        first_err = min(errors) if errors else ERR_NONE
        for c in range(chunks):
            lanes = np.zeros(LANES, dtype=np.uint16)
            part = pooled[c * LANES:(c + 1) * LANES]
            lanes[:part.size] = part
            self.lines.append("chunk {} {} {} {} {}".format(
                c, int(c == chunks - 1), int(poisoned), first_err, lanes[::-1].astype(">u2").tobytes().hex()))
            self.stats["chunks"] += 1
        self.stats["bags"] += 1

    # A job of B samples by F features, feature 0 dense
    def job_bags(self, dim, mode, samples, features, max_rows, empty_rate, poison_rate,
                 formats=None, long_rate=0.0):
        job = self.job % 4
        self.job += 1
        table_formats = formats or [int(f) for f in self.rng.integers(0, FORMATS, features - 1)]
        dense_fmt = int(self.rng.choice([FP32, BF16]))
        out_bf16 = int(self.rng.integers(0, 2))
        dense_first = int(self.rng.integers(0, 2))
        for s in range(samples):
            meta = {"sample": self.sample, "serial": self.sample % 8, "job": job,
                    "last_sample": int(s == samples - 1), "last_feature": features - 1,
                    "out_bf16": out_bf16, "dense_first": dense_first}
            self.sample += 1
            for f in range(features):
                if f == 0:
                    poison = self.rng.random() < poison_rate
                    self.bag(meta, 0, dense_fmt, SUM, dim, 1, row_poison=[poison],
                             row_err=[ERR_RD])
                    continue
                fmt = table_formats[(f - 1) % len(table_formats)]
                roll = self.rng.random()
                if roll < empty_rate:
                    poisoned = self.rng.random() < 0.3
                    err = int(self.rng.choice([ERR_OFFSET, ERR_RD])) if poisoned else ERR_NONE
                    self.bag(meta, f, fmt, mode, dim, 0, bag_poison=poisoned, bag_err=err)
                    continue
                if self.rng.random() < long_rate:
                    rows = int(self.rng.integers(20, 41))
                else:
                    rows = int(self.rng.integers(1, max_rows + 1))
                row_poison = self.rng.random(rows) < poison_rate
                row_err = [int(self.rng.choice([ERR_IDX_RANGE, ERR_RD])) for _ in range(rows)]
                self.bag(meta, f, fmt, mode, dim, rows, row_poison=row_poison, row_err=row_err)

    def phase(self, name):
        self.lines.append(f"phase {name}")

    def meta(self, last_feature=0):
        meta = {"sample": self.sample, "serial": self.sample % 8, "job": self.job % 4,
                "last_sample": 1, "last_feature": last_feature, "out_bf16": 0, "dense_first": 0}
        self.sample += 1
        self.job += 1
        return meta


def corner_phase(gen):
    """Every FP16, BF16 and FP8 encoding, every quantized value, FP32 corners, and -0.0."""
    gen.phase("corners")
    dim = D_MAX
    rows_per_bag = 8
    everything = np.arange(65536, dtype=np.uint32)
    for fmt in (FP16, BF16):
        order = gen.rng.permutation(everything)
        for start in range(0, order.size, dim * rows_per_bag):
            block = order[start:start + dim * rows_per_bag]
            raws = [block[r * dim:(r + 1) * dim].astype(np.uint16) for r in range(rows_per_bag)]
            gen.bag(gen.meta(), 1, fmt, SUM, dim, rows_per_bag, raws=raws)
    for fmt in (INT8, INT4):
        top = 256 if fmt == INT8 else 16
        for scale in SCALE_SPECIALS:
            for bias in (0x80000000, 0x00000000, 0x3F800000, 0xFF800000, 0x00000001):
                raw = np.arange(dim, dtype=np.uint32) % top
                gen.bag(gen.meta(), 2, fmt, SUM, dim, 1, raws=[raw],
                        scales=[int(scale)], biases=[bias])
    raws = [gen.rng.choice(FP32_SPECIALS, dim).astype(np.uint32) for _ in range(4)]
    gen.bag(gen.meta(), 3, FP32, SUM, dim, 4, raws=raws)

    # Every FP8 code in every mode, each row a permutation of the 256 codes
    for fmt in FP8_TYPES:
        for mode in (SUM, MEAN, WSUM):
            raws = [gen.rng.permutation(256).astype(np.uint8) for _ in range(4)]
            gen.bag(gen.meta(), 5, fmt, mode, dim, 4, raws=raws)

    # NaN codes, opposite E5M2 infinities in one element, and a zero weight on an infinity
    nan_codes = {FP8_E4M3: [0x7F, 0xFF], FP8_E5M2: [0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF]}
    for fmt, codes in nan_codes.items():
        raw = np.resize(np.array(codes + [0x00, 0x80, 0x01], dtype=np.uint8), 64)
        for mode in (SUM, MEAN, WSUM):
            gen.bag(gen.meta(), 6, fmt, mode, 64, 2, raws=[raw, raw[::-1].copy()],
                    weights=[0x3F800000, 0xBF800000])
    infinities = np.resize(np.array([0x7C, 0xFC], dtype=np.uint8), 64)
    for mode in (SUM, MEAN, WSUM):
        gen.bag(gen.meta(), 7, FP8_E5M2, mode, 64, 2, raws=[infinities, infinities[::-1].copy()],
                weights=[0x3F800000, 0x3F800000])
        gen.bag(gen.meta(), 7, FP8_E5M2, mode, 64, 3,
                raws=[infinities, np.full(64, 0x3C, np.uint8), infinities],
                weights=[0x3F800000, 0x3F800000, 0x3F800000])
    for weight in (0x00000000, 0x80000000):
        gen.bag(gen.meta(), 8, FP8_E5M2, WSUM, 64, 2,
                raws=[infinities, np.full(64, 0x3C, np.uint8)], weights=[weight, 0x3F800000])

    # -0.0 survives the first row, the sum, the mean and the weight
    neg_zero = {FP32: np.full(64, NEG_ZERO, np.uint32), FP16: np.full(64, 0x8000, np.uint32),
                BF16: np.full(64, 0x8000, np.uint32), INT8: np.zeros(64, np.uint32),
                INT4: np.zeros(64, np.uint32), FP8_E4M3: np.full(64, 0x80, np.uint8),
                FP8_E5M2: np.full(64, 0x80, np.uint8)}
    for fmt, raw in neg_zero.items():
        for mode in (SUM, MEAN, WSUM):
            for rows in (1, 3):
                gen.bag(gen.meta(), 4, fmt, mode, 64, rows, raws=[raw] * rows,
                        scales=[0xBF800000] * rows, biases=[NEG_ZERO] * rows,
                        weights=[0x3F800000] * rows)


def sweep_phase(gen):
    """Every D from 16 to D_MAX in every mode, every format in every job."""
    gen.phase("sweep")
    for dim in range(DIM_STEP, D_MAX + 1, DIM_STEP):
        for mode in (SUM, MEAN, WSUM):
            formats = [int(f) for f in gen.rng.permutation(FORMATS)]
            gen.job_bags(dim, mode, samples=3, features=FORMATS + 1, max_rows=5, empty_rate=0.15,
                         poison_rate=0.04, formats=formats, long_rate=0.03)


def random_phase(gen, jobs):
    """Random jobs weighted to small D, where bags interleave most."""
    gen.phase("random")
    for _ in range(jobs):
        dim = DIM_STEP * int(gen.rng.choice([1, 2, 3, 4, 4, 5, 6, 8, 12, 16]))
        mode = int(gen.rng.integers(0, 3))
        gen.job_bags(dim, mode, samples=int(gen.rng.integers(2, 5)),
                     features=int(gen.rng.integers(2, 9)), max_rows=8, empty_rate=0.1,
                     poison_rate=0.03, long_rate=0.02)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--random-jobs", type=int, default=80)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    gen = Generator(args.seed, special_rate=0.004)
    corner_phase(gen)
    sweep_phase(gen)
    random_phase(gen, args.random_jobs)
    gen.lines.append("end")
    if gen.sample >= 65536:
        sys.exit("pool_ref: too many samples for the 16-bit sample field")
    with open(args.out, "w") as out:
        out.write("\n".join(gen.lines) + "\n")
    stats = gen.stats
    print(f"pool_ref: seed {args.seed}, {stats['bags']} bags, {stats['rows']} rows, "
          f"{stats['chunks']} chunks, {stats['empty']} empty, {stats['poisoned']} poisoned")


if __name__ == "__main__":
    main()
