#!/usr/bin/env python3
"""Flatten unit test samples and the output rows expected from them."""

import argparse
import pathlib
import sys

import ml_dtypes
import numpy as np

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
BEAT_BYTES = 64
SERIAL_MOD = 8
JOB_SLOTS = 4

# FP32 patterns that exercise the BF16 rounding
SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
            0x7F800001, 0xFFBFFFFF, 0x7FFFFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F7F8000,
            0x00000001, 0x807FFFFF, 0x007F8000, 0x007FFFFF, 0x3F808000, 0x3F818000,
            0x3F807FFF, 0x3F808001, 0xBF7F8000]


def fp32_patterns(rng, count):
    """Random FP32 bit patterns: ordinary values, rounding ties, specials."""
    bits = rng.integers(0, 1 << 32, count, dtype=np.uint64).astype(np.uint32)
    normal = (rng.integers(100, 160, count).astype(np.uint32) << 23) | \
        (rng.integers(0, 1 << 23, count).astype(np.uint32)) | \
        (rng.integers(0, 2, count).astype(np.uint32) << 31)
    pick = rng.random(count)
    out = np.where(pick < 0.5, normal, bits)
    ties = pick >= 0.8
    out[ties] = (out[ties] & 0xFFFF0000) | rng.choice(
        np.array([0x8000, 0x7FFF, 0x8001, 0x0000, 0xFFFF], dtype=np.uint32), int(ties.sum()))
    special = rng.random(count) < 0.05
    out[special] = rng.choice(np.array(SPECIALS, dtype=np.uint32), int(special.sum()))
    return out.astype(np.uint32)


def bf16_round(bits):
    """FP32 bits to BF16 bits, round to nearest even, canonical NaN."""
    values = bits.view(np.float32)
    with np.errstate(invalid="ignore"):
        rounded = values.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
    nan = np.isnan(values)
    rounded[nan] = BF16_QNAN

    # Independent bit-level rounding as a cross-check of the library
    wide = bits.astype(np.uint64)
    manual = ((wide + 0x7FFF + ((wide >> 16) & 1)) >> 16).astype(np.uint16)
    manual[nan] = BF16_QNAN
    if not np.array_equal(rounded, manual):
        bad = int(np.flatnonzero(rounded != manual)[0])
        sys.exit(f"flat_vectors: ml_dtypes and bit rounding differ on {int(bits[bad]):08x}")
    return rounded


def bf16_widen(bits):
    """BF16 bits to FP32 bits, exact, canonical NaN."""
    with np.errstate(invalid="ignore"):
        values = bits.view(ml_dtypes.bfloat16).astype(np.float32)
    wide = values.view(np.uint32).copy()
    wide[np.isnan(values)] = FP32_QNAN
    return wide


def output_row(f, d, dense_first, bf16, dense, pairs):
    """Output row bytes with the pitch padding, pairs in (i, j) order."""
    elems = []
    if dense_first:
        elems.extend(int(v) for v in bf16_widen(dense))
    for i in range(f):
        for j in range(i + 1, f):
            elems.append(int(pairs[i, j]))
    row = np.array(elems, dtype=np.uint32)
    data = bf16_round(row).astype("<u2").tobytes() if bf16 else row.astype("<u4").tobytes()
    pitch = -(-len(data) // BEAT_BYTES) * BEAT_BYTES
    return data + bytes(pitch - len(data)), len(elems)


def plan(args, rng):
    """Feature counts and dimensions: the edges first, then random ones."""
    dims = list(range(16, args.d_max + 1, 16))
    edges = sorted({2, 3, args.f_max, args.n, args.n + 1, 2 * args.n + 1, args.f_max - 1})
    runs = []
    for f in edges:
        if 2 <= f <= args.f_max:
            runs.append((f, dims[0]))
            runs.append((f, dims[-1]))
    while len(runs) < args.samples:
        runs.append((int(rng.integers(2, args.f_max + 1)), int(rng.choice(dims))))
    order = rng.permutation(len(runs))
    return [runs[k] for k in order]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("--f-max", type=int, required=True)
    parser.add_argument("--d-max", type=int, required=True)
    parser.add_argument("--samples", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    if args.d_max % 16 or not 16 <= args.d_max <= 256 or not 2 <= args.f_max <= 64:
        sys.exit("flat_vectors: D_MAX or F_MAX out of range")

    rng = np.random.default_rng(args.seed)
    runs = plan(args, rng)
    print(f"flat_vectors: {len(runs)} samples, N {args.n}, D_MAX {args.d_max}, "
          f"F_MAX {args.f_max}")
    with args.out.open("w") as out:
        out.write(f"samples {len(runs)}\n")
        for index, (f, d) in enumerate(runs):
            dense_first = int(index % 4 in (1, 3))
            bf16 = int(index % 4 in (2, 3))
            dense = rng.integers(0, 1 << 16, d, dtype=np.uint32).astype(np.uint16)
            dense[rng.random(d) < 0.05] = BF16_QNAN
            pairs = fp32_patterns(rng, f * f).reshape(f, f)
            row, elems = output_row(f, d, dense_first, bf16, dense, pairs)

            errs = int(rng.integers(0, 128))
            first_err = int(rng.integers(0, 8))
            first_feature = int(rng.integers(0, f))
            poisoned = int(rng.integers(0, f + 1))
            job = int(rng.integers(0, JOB_SLOTS))
            last_sample = int(rng.integers(0, 2))
            beats = len(row) // BEAT_BYTES

            out.write(f"sample {f} {d} {dense_first} {bf16} {elems} {beats}\n")
            out.write(f"meta {job} {index % SERIAL_MOD} {index} {last_sample}\n")
            out.write(f"stat {errs} {first_err} {first_feature} {poisoned}\n")
            out.write("dense " + " ".join(f"{int(v):04x}" for v in dense) + "\n")
            out.write("pairs " + " ".join(f"{int(v):08x}" for v in pairs.ravel()) + "\n")
            for b in range(beats):
                chunk = row[b * BEAT_BYTES:(b + 1) * BEAT_BYTES]
                out.write(f"beat {int.from_bytes(chunk, 'little'):0128x}\n")


if __name__ == "__main__":
    main()
