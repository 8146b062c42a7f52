#!/usr/bin/env python3
"""Interaction array test vectors and expected results."""

import argparse
import pathlib
import sys

import ml_dtypes
import numpy as np

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0
SERIAL_MOD = 8
ERR_ECC_UE = 6
POOL_ERRORS = (3, 4, 5)

# value mixes, picked per sample
KINDS = ("normal", "special", "tiny", "huge", "zeros", "cancel")
SPECIALS = [0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x0080, 0x7F7F, 0xFF7F,
            0x7F80, 0xFF80, 0x7FC0, 0xFFC0, 0x7F81, 0xFFFF]


def tiles(f, n):
    """Visit order of the specification: (I, J), I <= J, row by row."""
    nb = -(-f // n)
    order = [(i, j) for i in range(nb) for j in range(i, nb)]
    if f % n == 1:
        order.pop()
    return order


def tile_count(f, n):
    nb = -(-f // n)
    return nb * (nb + 1) // 2 - (1 if f % n == 1 else 0)


def read_count(f, d, n):
    chunks = -(-d // (64 // n))
    return sum(chunks * (1 if i == j else 2) for i, j in tiles(f, n))


def bf16_bits(rng, kind, shape):
    """Random BF16 bit patterns of one value mix."""
    sign = rng.integers(0, 2, shape, dtype=np.uint16) << 15
    mant = rng.integers(0, 128, shape, dtype=np.uint16)
    if kind == "tiny":
        # products in the FP32 subnormal range
        exp = rng.integers(48, 64, shape, dtype=np.uint16)
    elif kind == "huge":
        # Mostly positive features, so overflowing sums stay infinite.
        # Features 0 and 1 are always positive.
        exp = rng.integers(180, 255, shape, dtype=np.uint16)
        negative = rng.random((shape[0], 1)) < 0.3
        negative[:2] = False
        sign &= negative.astype(np.uint16) * np.uint16(0x8000)
    else:
        exp = rng.integers(118, 137, shape, dtype=np.uint16)
    bits = (sign | (exp << 7) | mant).astype(np.uint16)
    if kind == "special":
        pick = rng.random(shape) < 0.02
        bits[pick] = rng.choice(np.array(SPECIALS, dtype=np.uint16), int(pick.sum()))
    if kind == "zeros":
        # Zero features of alternating sign give -0 and +0 dot products.
        # Features 0 and 1 always stay zero.
        rows = (np.arange(shape[0], dtype=np.uint16) & 1)[:, None] << 15
        bits = np.broadcast_to(rows, shape).astype(np.uint16).copy()
        keep = rng.random(shape[0]) < 0.2
        keep[:2] = False
        bits[keep] = (sign | (exp << 7) | mant)[keep]
    if kind == "cancel":
        # Feature 2k + 1 is feature 2k with odd elements negated, and elements
        # come in equal pairs, so s0 + s1 and s2 + s3 cancel exactly.
        bits[:, 1::2] = bits[:, 0::2]
        for row in range(1, shape[0], 2):
            bits[row] = bits[row - 1]
            bits[row, 1::2] ^= 0x8000
    return bits


def dot_products(x):
    """Pair results in the specified order: four partial sums, then combine."""
    with np.errstate(all="ignore"):
        p = x[:, None, :] * x[None, :, :]
        s = p[:, :, 0:4].copy()
        for m in range(1, x.shape[1] // 4):
            s = s + p[:, :, 4 * m:4 * m + 4]
        return (s[:, :, 0] + s[:, :, 1]) + (s[:, :, 2] + s[:, :, 3])


def fp32_bits(values):
    bits = values.astype(np.float32).view(np.uint32).copy()
    bits[np.isnan(values)] = FP32_QNAN
    return bits


def merge_ue(stat, feature):
    errs, first_err, first_feature, poisoned = stat
    errs |= 1 << (ERR_ECC_UE - 1)
    if (first_err == 0 or feature < first_feature or
            (feature == first_feature and ERR_ECC_UE < first_err)):
        first_err, first_feature = ERR_ECC_UE, feature
    return errs, first_err, first_feature, poisoned


def make_sample(rng, index, f, d, n, kind, early, gap, ue_words, pool_error):
    chunk_elems = 64 // n
    chunks = -(-d // chunk_elems)
    bits = bf16_bits(rng, kind, (f, d))

    # uncorrectable words
    ue = set()
    for _ in range(ue_words):
        ue.add((int(rng.integers(0, f)), int(rng.integers(0, chunks))))
    operand_bits = bits.copy()
    for feature, chunk in ue:
        operand_bits[feature, chunk * chunk_elems:(chunk + 1) * chunk_elems] = BF16_QNAN

    x = operand_bits.view(ml_dtypes.bfloat16).astype(np.float32)
    result = fp32_bits(dot_products(x))
    pairs = [int(result[i, j]) for i in range(f) for j in range(i + 1, f)]

    # incoming status from pooling
    if pool_error is None:
        pool_error = rng.random() < 0.4
    if pool_error:
        first_err = int(rng.choice(POOL_ERRORS))
        first_feature = 0 if pool_error == "first" else int(rng.integers(0, f))
        errs = 1 << (first_err - 1)
        for code in POOL_ERRORS:
            if rng.random() < 0.3:
                errs |= 1 << (code - 1)
        poisoned = int(rng.integers(1, f + 1))
    else:
        errs, first_err, first_feature, poisoned = 0, 0, 0, 0
    stat_in = (errs, first_err, first_feature, poisoned)
    stat_out = merge_ue(stat_in, min(w[0] for w in ue)) if ue else stat_in

    meta = {
        "job": int(rng.integers(0, 4)),
        "serial": index % SERIAL_MOD,
        "sample": index,
        "last_sample": int(rng.integers(0, 2)),
        "dim": d // 16 - 1,
        "out_bf16": int(rng.integers(0, 2)),
        "dense_first": int(rng.integers(0, 2)),
    }
    return {
        "f": f, "d": d, "kind": kind, "early": early, "gap": gap,
        "tiles": tile_count(f, n), "reads": read_count(f, d, n), "meta": meta,
        "stat_in": stat_in, "stat_out": stat_out, "bits": bits,
        "dense": [int(v) for v in operand_bits[0]], "ue": sorted(ue), "pairs": pairs,
    }


def plan(args, rng):
    """Feature counts, dimensions and start modes of the run."""
    runs = []
    d_values = [d for d in args.dims if d <= args.d_max]
    # every F at the first dimension, then every F or a spread of F at the others
    for f in range(2, args.f_max + 1):
        runs.append((f, d_values[0]))
    for d in d_values[1:]:
        if args.sweep:
            spread = range(2, args.f_max + 1)
        else:
            spread = {2, args.f_max, args.n + 1, 2 * args.n + 1, args.n,
                      int(rng.integers(2, args.f_max + 1))}
        for f in sorted(spread):
            if 2 <= f <= args.f_max:
                runs.append((f, d))
    for _ in range(args.extra):
        runs.append((int(rng.integers(2, args.f_max + 1)), int(rng.choice(d_values))))
    order = list(range(len(runs)))
    rng.shuffle(order)
    return [runs[i] for i in order]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--n", type=int, required=True)
    parser.add_argument("--f-max", type=int, required=True)
    parser.add_argument("--d-max", type=int, required=True)
    parser.add_argument("--dims", type=int, nargs="+", required=True)
    parser.add_argument("--sweep", action="store_true",
                        help="every F at every dimension")
    parser.add_argument("--extra", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    if any(d % 16 or d > args.d_max for d in args.dims):
        sys.exit("ia_vectors: every dimension must be a multiple of 16 up to D_MAX")

    rng = np.random.default_rng(args.seed)
    samples = []
    for index, (f, d) in enumerate(plan(args, rng)):
        kind = KINDS[(index // 2) % len(KINDS)] if index % 2 == 0 else "normal"
        early = index == 0 or rng.random() < 0.6
        gap = 0 if early else int(rng.integers(0, 40))
        # every eighth sample has an ECC_UE that wins, and every eighth one
        # an ECC_UE behind a pooling error
        pool_error = None
        ue_words = int(rng.integers(1, 4)) if rng.random() < 0.25 else 0
        if kind == "zeros":
            ue_words = 0
        if index % 8 == 3:
            ue_words, pool_error = 1, False
        if index % 8 == 5:
            ue_words, pool_error = 2, "first"
        samples.append(make_sample(rng, index, f, d, args.n, kind, early, gap, ue_words,
                                   pool_error))

    with args.out.open("w") as out:
        out.write(f"samples {len(samples)}\n")
        for s in samples:
            m = s["meta"]
            out.write(f"sample {s['f']} {s['d']} {s['tiles']} {s['reads']} "
                      f"{int(s['early'])} {s['gap']}\n")
            out.write(f"meta {m['job']} {m['serial']} {m['sample']} {m['last_sample']} "
                      f"{m['dim']} {m['out_bf16']} {m['dense_first']}\n")
            out.write("stat {} {} {} {}\n".format(*s["stat_in"]))
            out.write("expect {} {} {} {}\n".format(*s["stat_out"]))
            out.write("x " + " ".join(f"{v:04x}" for v in s["bits"].ravel()) + "\n")
            out.write(f"ue {len(s['ue'])} " + " ".join(f"{f} {c}" for f, c in s["ue"]) + "\n")
            out.write("dense " + " ".join(f"{v:04x}" for v in s["dense"]) + "\n")
            out.write("r " + " ".join(f"{v:08x}" for v in s["pairs"]) + "\n")

    kinds = {k: sum(s["kind"] == k for s in samples) for k in KINDS}
    print(f"ia_vectors: {len(samples)} samples, N={args.n}, "
          f"cycles {sum(s['tiles'] * s['d'] for s in samples)}, kinds {kinds}")


if __name__ == "__main__":
    main()
