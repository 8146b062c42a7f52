#!/usr/bin/env python3
"""Check the SECDED matrix package and write encoder test vectors."""

import argparse
import re
import sys

import numpy as np

DATA_W = 64
CHECK_W = 8


def parse_package(path):
    text = open(path, encoding="ascii").read()
    columns = {}
    for bits, index in re.findall(r"8'b([01]{8}),?\s*//\s*data\s+(\d+)", text):
        columns[int(index)] = int(bits, 2)
    rows = {}
    for value, index in re.findall(r"64'h([0-9a-fA-F]{16}),?\s*//\s*check\s+(\d+)", text):
        rows[int(index)] = int(value, 16)
    if sorted(columns) != list(range(DATA_W)):
        sys.exit(f"secded_ref: found {len(columns)} data columns, expected {DATA_W}")
    if sorted(rows) != list(range(CHECK_W)):
        sys.exit(f"secded_ref: found {len(rows)} check rows, expected {CHECK_W}")
    return [columns[i] for i in range(DATA_W)], [rows[r] for r in range(CHECK_W)]


def check_matrix(columns, rows):
    # Hsiao conditions: distinct odd-weight data columns, none a unit column
    problems = []
    if len(set(columns)) != DATA_W:
        problems.append("data columns are not distinct")
    for i, col in enumerate(columns):
        weight = bin(col).count("1")
        if weight % 2 == 0 or weight < 3:
            problems.append(f"data column {i} has weight {weight}")
    for r, row in enumerate(rows):
        expected = sum(1 << i for i, col in enumerate(columns) if (col >> r) & 1)
        if row != expected:
            problems.append(f"check row {r} disagrees with the columns")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--package", required=True)
    parser.add_argument("--words", type=int, default=3000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    columns, rows = parse_package(args.package)
    problems = check_matrix(columns, rows)
    for problem in problems:
        print(f"secded_ref: {problem}")
    if problems:
        sys.exit(1)
    row_weights = [bin(row).count("1") for row in rows]
    print(f"secded_ref: matrix ok, row weights {row_weights}")

    # Data words: corners, walking ones, random
    rng = np.random.default_rng(args.seed)
    words = [0, (1 << DATA_W) - 1]
    words += [1 << i for i in range(DATA_W)]
    words += [((1 << DATA_W) - 1) ^ (1 << i) for i in range(DATA_W)]
    random_words = rng.integers(0, 1 << 63, size=args.words, dtype=np.uint64, endpoint=True)
    random_words ^= rng.integers(0, 2, size=args.words, dtype=np.uint64) << np.uint64(63)
    words += [int(w) for w in random_words]

    # Check bits as H times data over GF(2)
    h_data = np.array([[(col >> r) & 1 for col in columns] for r in range(CHECK_W)], dtype=np.uint8)
    bits = np.array([[(w >> i) & 1 for i in range(DATA_W)] for w in words], dtype=np.uint8)
    checks = (bits @ h_data.T.astype(np.int64)) % 2
    check_values = (checks * (1 << np.arange(CHECK_W))).sum(axis=1)

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(f"{len(words)}\n")
        for word, check in zip(words, check_values):
            handle.write(f"{word:016x} {int(check):02x}\n")
    print(f"secded_ref: wrote {len(words)} vectors")


if __name__ == "__main__":
    main()
