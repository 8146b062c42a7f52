#!/usr/bin/env python3
"""Index fetch reference model.

Builds jobs, the control-read memory image and the error beats of one test
suite, and predicts the bag token stream and the row request stream from the
interface specification (sections Jobs and memory layout, Bags, Rows, Errors,
Numerics and Backward scatter-add). The testbench replays the jobs and
compares both streams. Bags and rows of backward jobs are marked, because the
index fetch sends them to the gradient unit.
"""

import argparse
import os
import random
import struct
from fractions import Fraction
from types import SimpleNamespace

import numpy as np

BEAT = 64
PAGE = 4096

MODE_SUM, MODE_MEAN, MODE_WSUM = 0, 1, 2
FMT_FP32, FMT_FP16, FMT_BF16, FMT_INT8, FMT_INT4 = 0, 1, 2, 3, 4
FMT_FP8_E4M3, FMT_FP8_E5M2 = 5, 6
FORMATS = 7
ERR_NONE, ERR_OFFSET, ERR_IDX_RANGE, ERR_RD = 0, 3, 4, 5
FP32_ONE = 0x3F800000


def recip_bits(length):
    """fp32(1/L), rounded to nearest even from the exact quotient."""
    value = Fraction(1, length)
    exponent = 0
    while value >= 2:
        value /= 2
        exponent += 1
    while value < 1:
        value *= 2
        exponent -= 1
    scaled = value * (1 << 23)
    mantissa = scaled.numerator // scaled.denominator
    half = scaled - mantissa
    if half > Fraction(1, 2) or (half == Fraction(1, 2) and mantissa & 1):
        mantissa += 1
    if mantissa == 1 << 24:
        mantissa >>= 1
        exponent += 1
    return ((exponent + 127) << 23) | (mantissa - (1 << 23))


def row_size(fmt, dim):
    return {FMT_FP32: 4 * dim, FMT_FP16: 2 * dim, FMT_BF16: 2 * dim,
            FMT_INT8: dim + 8, FMT_INT4: dim // 2 + 8,
            FMT_FP8_E4M3: dim, FMT_FP8_E5M2: dim}[fmt]


def pitch(fmt, dim):
    return (row_size(fmt, dim) + 15) // 16 * 16


def quantized(fmt):
    return fmt in (FMT_INT8, FMT_INT4)


def payload(fmt, dim):
    return dim if fmt == FMT_INT8 else dim // 2


class Memory:
    """Sparse beat image with a bump allocator."""

    def __init__(self, rng, base):
        self.rng = rng
        self.next = base
        self.beats = {}
        self.errors = set()

    def alloc(self, nbytes, scatter=True):
        if scatter:
            self.next += self.rng.choice([0, 0, 64, 192, self.rng.randrange(0, PAGE, 64)])
        addr = self.next
        self.next += (nbytes + BEAT - 1) // BEAT * BEAT + BEAT
        return addr

    def write(self, addr, data):
        """Write bytes; every beat touched is filled with noise first."""
        first = addr // BEAT
        last = (addr + max(len(data), 1) - 1) // BEAT
        for beat in range(first, last + 1):
            if beat not in self.beats:
                self.beats[beat] = bytearray(self.rng.getrandbits(8) for _ in range(BEAT))
        for i, byte in enumerate(data):
            beat, offset = divmod(addr + i, BEAT)
            self.beats[beat][offset] = byte

    def beat_of(self, addr):
        return addr // BEAT

    def failed(self, addr):
        return self.beat_of(addr) in self.errors


def pack_ints(values, wide):
    """Little-endian two's complement list of 8- or 4-byte integers."""
    mask = (1 << 64) - 1 if wide else (1 << 32) - 1
    code = "<Q" if wide else "<I"
    return b"".join(struct.pack(code, v & mask) for v in values)


def make_offsets(rng, batch, wide, lengths, corrupt):
    start = rng.randrange(0, 40)
    offsets = [start]
    for length in lengths:
        offsets.append(offsets[-1] + length)
    for _ in range(corrupt):
        s = rng.randrange(0, batch + 1)
        kind = rng.choice(["negative", "decrease", "large"] if wide else ["negative", "decrease"])
        if kind == "negative":
            offsets[s] = -rng.randrange(1, 1 << 20)
        elif kind == "decrease" and s > 0:
            offsets[s] = max(0, offsets[s - 1] - rng.randrange(1, 5))
        elif kind == "large":
            offsets[s] = (1 << 32) + rng.randrange(0, 1 << 20)
    return offsets


def pick_lengths(rng, batch, profile):
    lengths = []
    for _ in range(batch):
        if profile == "small":
            length = rng.choice([0, 1, 1, 2, 3, 4])
        elif profile == "medium":
            length = rng.randrange(0, 41)
        elif profile == "long":
            length = rng.randrange(33, 300)
        elif profile == "sparse":
            length = 1 if rng.random() < 0.02 else 0
        elif profile.startswith("fixed"):
            length = int(profile[5:])
        else:
            length = rng.choice([0, 1, 2, 5, 17, 31, 32, 33, 64, 100])
        lengths.append(length)
    return lengths


def make_job(rng, mem, cfg):
    job = SimpleNamespace()
    job.batch = cfg["batch"]
    job.tables = cfg["tables"]
    job.dim = cfg.get("dim", rng.randrange(16, 257, 16))
    job.mode = cfg.get("mode", rng.randrange(3))
    job.wide = cfg.get("wide", rng.randrange(2))
    job.out_bf16 = rng.randrange(2)
    job.dense_first = rng.randrange(2)
    job.dense_bf16 = cfg.get("dense_bf16", rng.randrange(2))
    job.backward = cfg.get("backward", 0)
    if job.backward:
        # The command processor clears the fields a backward job ignores
        job.out_bf16 = 0
        job.dense_first = 0
    job.dense_addr = rng.randrange(0, 1 << 40, 64)
    job.out_addr = rng.randrange(0, 1 << 40, 64)
    job.overlap = cfg.get("overlap", 0)
    width = 8 if job.wide else 4
    job.table_list = []
    for t in range(job.tables):
        table = SimpleNamespace()
        table.fmt = cfg.get("fmt", rng.randrange(FORMATS))
        if "fmts" in cfg:
            table.fmt = cfg["fmts"][t % len(cfg["fmts"])]
        if job.backward:
            table.fmt = FMT_FP32
        rows_kind = rng.random()
        if rows_kind < 0.05:
            table.rows = 0
        elif rows_kind < 0.2:
            table.rows = rng.randrange(1 << 31, 1 << 32)
        else:
            table.rows = rng.randrange(1, 2000)
        table.rows = cfg.get("rows", table.rows)
        table.base = rng.randrange(0, 1 << 46, cfg.get("base_align", 64))
        lengths = pick_lengths(rng, job.batch, cfg.get("profile", "mixed"))
        table.offsets = make_offsets(rng, job.batch, job.wide, lengths, cfg.get("corrupt", 0))
        valid_ends = [o for o in table.offsets if 0 <= o < (1 << 32)]
        list_len = max(valid_ends + [1]) + rng.randrange(0, 20)
        table.indices = []
        for _ in range(list_len):
            r = rng.random()
            if r < cfg.get("bad_index", 0.02) / 2:
                table.indices.append(table.rows)
            elif r < cfg.get("bad_index", 0.02):
                if job.wide and rng.randrange(2):
                    table.indices.append(rng.choice([-1, 1 << 32, (1 << 40) + 3, -(1 << 40)]))
                else:
                    table.indices.append(-rng.randrange(1, 1000))
            elif "ramp" in cfg:
                table.indices.append(len(table.indices) % cfg["ramp"])
            elif table.rows == 0:
                table.indices.append(rng.randrange(0, 100))
            else:
                table.indices.append(rng.randrange(0, table.rows))
        weights = np.array([rng.gauss(0.0, 2.0) for _ in range(list_len)], dtype=np.float32)
        table.weights = [int(w) for w in weights.view(np.uint32)]

        table.offset_addr = mem.alloc((job.batch + 1) * width)
        mem.write(table.offset_addr, pack_ints(table.offsets, job.wide))
        table.index_addr = mem.alloc(list_len * width)
        mem.write(table.index_addr, pack_ints(table.indices, job.wide))
        table.weight_addr = mem.alloc(list_len * 4)
        if job.mode == MODE_WSUM:
            mem.write(table.weight_addr, b"".join(struct.pack("<I", w) for w in table.weights))
        else:
            table.weight_addr = rng.randrange(0, 1 << 47, 64)

        # Fail a few beats of the lists
        for _ in range(cfg.get("offset_errors", 0)):
            beat = mem.beat_of(table.offset_addr) + rng.randrange((job.batch * width) // BEAT + 1)
            mem.errors.add(beat)
        for _ in range(cfg.get("index_errors", 0)):
            beat = mem.beat_of(table.index_addr) + rng.randrange((list_len * width - 1) // BEAT + 1)
            mem.errors.add(beat)
        if job.mode == MODE_WSUM:
            for _ in range(cfg.get("weight_errors", 0)):
                span = (list_len * 4 - 1) // BEAT + 1
                beat = mem.beat_of(table.weight_addr) + rng.randrange(span)
                mem.errors.add(beat)
        job.table_list.append(table)
    return job


def beats_spanned(addr, size):
    return ((addr % BEAT) + size - 1) // BEAT + 1


def predict(job, mem, bags, rows):
    """Append the bag tokens and row requests of one job.

    A gather job walks samples in order and, within a sample, the dense vector
    and then tables 1 to T. A backward job has no dense bag and walks the
    tables in order, each over all samples.
    """
    dim = job.dim
    dense_size = 2 if job.dense_bf16 else 4

    def common(s):
        return dict(job=job.slot, sample=s, last_sample=int(s == job.batch - 1),
                    last_feature=job.tables, dim=dim // 16 - 1, out_bf16=job.out_bf16,
                    dense_first=job.dense_first, port=job.backward)

    if job.backward:
        for t in range(job.tables):
            for s in range(job.batch):
                predict_table_bag(job, mem, bags, rows, common(s), s, t)
        return

    for s in range(job.batch):
        # Dense vector
        bag_index = len(bags)
        bags.append(dict(common(s), feature=0, fmt=FMT_BF16 if job.dense_bf16 else FMT_FP32,
                         mode=MODE_SUM, rows=1, recip=FP32_ONE, poison=0, err=ERR_NONE))
        addr = job.dense_addr + s * dim * dense_size
        rows.append(dict(bag=bag_index, last_of_bag=1, addr=addr,
                         fmt=FMT_BF16 if job.dense_bf16 else FMT_FP32, dim=dim // 16 - 1,
                         hot_lookup=0,
                         beats=beats_spanned(addr, dim * dense_size), poison=0, err=0,
                         weight=FP32_ONE, sb_en=0, sb_beat=0, sb_word=0, port=0))
        for t in range(job.tables):
            predict_table_bag(job, mem, bags, rows, common(s), s, t)


def predict_table_bag(job, mem, bags, rows, common, s, t):
    """Append the bag token of table t, sample s, and its row requests."""
    dim = job.dim
    width = 8 if job.wide else 4
    sign_mask = 1 << 63 if job.wide else 1 << 31
    full = (1 << 64) if job.wide else (1 << 32)
    table = job.table_list[t]

    def signed(value):
        value &= full - 1
        return value - full if value & sign_mask else value

    lo = signed(table.offsets[s])
    hi = signed(table.offsets[s + 1])
    lo_fail = mem.failed(table.offset_addr + s * width)
    hi_fail = mem.failed(table.offset_addr + (s + 1) * width)
    lo_bad = lo < 0 or lo >= (1 << 32)
    hi_bad = hi < 0 or hi >= (1 << 32)
    offset_err = ((not lo_fail and lo_bad) or (not hi_fail and hi_bad)
                  or (not lo_fail and not hi_fail and hi < lo))
    bag = dict(common, feature=t + 1, fmt=table.fmt, mode=job.mode)
    if offset_err or lo_fail or hi_fail:
        bag.update(rows=0, recip=FP32_ONE, poison=1,
                   err=ERR_OFFSET if offset_err else ERR_RD)
        bags.append(bag)
        return
    length = hi - lo
    recip = recip_bits(length) if (job.mode == MODE_MEAN and length >= 1) else FP32_ONE
    bag.update(rows=length, recip=recip, poison=0, err=ERR_NONE)
    bag_index = len(bags)
    bags.append(bag)
    for k, position in enumerate(range(lo, hi)):
        index_fail = mem.failed(table.index_addr + position * width)
        weight_fail = (job.mode == MODE_WSUM
                       and mem.failed(table.weight_addr + position * 4))
        index = signed(table.indices[position])
        poison, err = 0, ERR_NONE
        if index_fail:
            poison, err = 1, ERR_RD
        elif index < 0 or index >= table.rows:
            poison, err = 1, ERR_IDX_RANGE
        elif weight_fail:
            poison, err = 1, ERR_RD
        row_index = 0 if poison else index
        addr = table.base + row_index * pitch(table.fmt, dim)
        weight = table.weights[position] if (job.mode == MODE_WSUM and not poison) \
            else FP32_ONE
        has_scale = quantized(table.fmt)
        scale = (addr % BEAT) + payload(table.fmt, dim)
        rows.append(dict(bag=bag_index, last_of_bag=int(k == length - 1), addr=addr,
                         fmt=table.fmt, dim=dim // 16 - 1, hot_lookup=job.hot_lookup,
                         beats=beats_spanned(addr, row_size(table.fmt, dim)),
                         poison=poison, err=err, weight=weight,
                         sb_en=int(has_scale),
                         sb_beat=scale // BEAT if has_scale else 0,
                         sb_word=(scale % BEAT) // 8 if has_scale else 0,
                         port=job.backward))


def suite_configs(name, rng):
    if name == "mixed":
        configs = [
            dict(batch=1, tables=1, profile="small"),
            dict(batch=16, tables=2, wide=0, profile="mixed"),
            dict(batch=8, tables=3, wide=1, profile="mixed", mode=MODE_MEAN),
            dict(batch=33, tables=5, wide=1, profile="mixed", corrupt=4, mode=MODE_MEAN),
            dict(batch=40, tables=4, wide=0, profile="medium", corrupt=3,
                 offset_errors=1, index_errors=2, weight_errors=2, mode=MODE_WSUM),
            dict(batch=200, tables=63, profile="small", corrupt=1),
            dict(batch=300, tables=2, wide=0, profile="small", bad_index=0.05),
            dict(batch=12, tables=3, wide=1, profile="long", mode=MODE_MEAN),
            dict(batch=64, tables=6, profile="mixed", offset_errors=1, index_errors=1,
                 weight_errors=1, mode=MODE_WSUM, wide=1),
            dict(batch=17, tables=1, wide=1, profile="medium", mode=MODE_MEAN),
            dict(batch=48, tables=12, profile="mixed", corrupt=2, offset_errors=1),
            dict(batch=3, tables=2, profile="long", mode=MODE_WSUM, wide=0),
        ]
        for fmt in range(FORMATS):
            configs.append(dict(batch=rng.randrange(1, 60), tables=rng.randrange(1, 9),
                                fmt=fmt, profile="mixed", corrupt=rng.randrange(3),
                                index_errors=rng.randrange(2)))
        for _ in range(6):
            configs.append(dict(batch=rng.randrange(1, 120), tables=rng.randrange(1, 20),
                                profile=rng.choice(["small", "medium", "mixed"]),
                                corrupt=rng.randrange(3), offset_errors=rng.randrange(2),
                                index_errors=rng.randrange(2), weight_errors=rng.randrange(2)))
        return configs
    if name == "backward":
        # Backward jobs between gather jobs: one table and many, empty and poisoned bags,
        # failed list reads, INT64 lists, and batches that end on an offset beat boundary
        configs = [
            dict(batch=1, tables=1, profile="small", backward=1),
            dict(batch=40, tables=1, wide=0, profile="mixed", mode=MODE_MEAN, backward=1),
            dict(batch=16, tables=2, wide=0, profile="mixed"),
            dict(batch=33, tables=5, wide=1, profile="mixed", corrupt=4, mode=MODE_MEAN,
                 backward=1),
            dict(batch=48, tables=4, wide=0, profile="medium", corrupt=3, offset_errors=1,
                 index_errors=2, weight_errors=2, mode=MODE_WSUM, backward=1),
            dict(batch=64, tables=6, wide=1, profile="mixed", offset_errors=1, index_errors=1,
                 weight_errors=1, mode=MODE_WSUM, backward=1),
            dict(batch=8, tables=3, wide=1, profile="mixed", mode=MODE_MEAN),
            dict(batch=300, tables=3, wide=0, profile="small", bad_index=0.05, backward=1),
            dict(batch=200, tables=63, profile="small", corrupt=1, backward=1),
            dict(batch=128, tables=2, wide=1, profile="sparse", backward=1),
            dict(batch=32, tables=3, wide=0, profile="fixed1", backward=1),
            dict(batch=12, tables=3, wide=1, profile="long", mode=MODE_MEAN, backward=1),
            dict(batch=3, tables=2, profile="long", mode=MODE_WSUM, wide=0, backward=1),
            dict(batch=17, tables=4, profile="mixed", corrupt=2),
        ]
        for _ in range(8):
            configs.append(dict(batch=rng.randrange(1, 120), tables=rng.randrange(1, 20),
                                profile=rng.choice(["small", "medium", "mixed"]),
                                corrupt=rng.randrange(3), offset_errors=rng.randrange(2),
                                index_errors=rng.randrange(2), weight_errors=rng.randrange(2),
                                backward=rng.randrange(2)))
        return configs
    if name.startswith("backward_rate"):
        # One job, because the next backward job starts only after this one drained
        return [dict(batch=128, tables=8, wide=int(name[-1]), profile="fixed32", mode=MODE_WSUM,
                     bad_index=0.0, backward=1)]
    if name == "fp8":
        # Indices 0 to 63 from page-aligned bases put FP8 rows at every granule offset their D
        # allows, and some of them end exactly on a 4 KB boundary (row 31 at D = 128). INT8
        # tables of the same D share every job.
        configs = []
        for dim in range(16, 257, 16):
            configs.append(dict(batch=8, tables=3, dim=dim, profile="fixed8", rows=64, ramp=64,
                                base_align=PAGE, bad_index=0.01,
                                fmts=[FMT_FP8_E4M3, FMT_FP8_E5M2, FMT_INT8]))
        return configs
    if name == "long":
        # One bag far larger than any buffer, then short bags again
        return [dict(batch=2, tables=1, wide=1, profile="long", mode=MODE_MEAN, long_bag=5000),
                dict(batch=4, tables=2, wide=0, profile="long", mode=MODE_WSUM, long_bag=3000)]
    if name == "rate":
        return [dict(batch=96, tables=8, wide=0, profile="fixed32", mode=MODE_SUM, fmt=FMT_BF16,
                     bad_index=0.0),
                dict(batch=64, tables=8, wide=1, profile="fixed32", mode=MODE_WSUM, fmt=FMT_INT8,
                     bad_index=0.0, overlap=1)]
    if name == "big":
        # Largest batch, mostly empty bags
        return [dict(batch=65535, tables=1, wide=1, profile="sparse", mode=MODE_MEAN,
                     bad_index=0.0, corrupt=3),
                dict(batch=65535, tables=1, wide=0, profile="sparse", mode=MODE_SUM,
                     bad_index=0.0)]
    if name.startswith("sweep") or name.startswith("bsweep"):
        # Fixed bag length L over T tables, with 4- or 8-byte indices, gather or backward
        backward = int(name.startswith("b"))
        tables, length, wide = (int(x) for x in name[5 + backward:].split("_"))
        return [dict(batch=min(4000, 40000 // (tables * length + 1)), tables=tables, wide=wide,
                     profile="fixed%d" % length, mode=MODE_SUM, fmt=FMT_BF16, bad_index=0.0,
                     backward=backward)]
    raise SystemExit(f"unknown suite {name}")


def write_suite(args):
    rng = random.Random(args.seed)
    mem = Memory(rng, 0x1000_0000)
    jobs = []
    for i, cfg in enumerate(suite_configs(args.suite, rng)):
        job = make_job(rng, mem, cfg)
        if "long_bag" in cfg:
            # Stretch the first bag of the first table and rewrite its lists
            table = job.table_list[0]
            extra = cfg["long_bag"]
            table.offsets = [table.offsets[0]] + [o + extra for o in table.offsets[1:]]
            width = 8 if job.wide else 4
            list_len = table.offsets[-1] + 4
            table.indices = [rng.randrange(0, max(table.rows, 1)) for _ in range(list_len)]
            table.weights = [int(w) for w in np.array(
                [rng.gauss(0.0, 1.0) for _ in range(list_len)], dtype=np.float32).view(np.uint32)]
            table.offset_addr = mem.alloc((job.batch + 1) * width)
            mem.write(table.offset_addr, pack_ints(table.offsets, job.wide))
            table.index_addr = mem.alloc(list_len * width)
            mem.write(table.index_addr, pack_ints(table.indices, job.wide))
            if job.mode == MODE_WSUM:
                table.weight_addr = mem.alloc(list_len * 4)
                mem.write(table.weight_addr, b"".join(struct.pack("<I", w) for w in table.weights))
        job.slot = i % 4
        # Two jobs in three ask for lookups, without drawing from the generator. A backward
        # job never does.
        job.hot_lookup = int(i % 3 != 1 and not job.backward)
        job.half = i % 2
        jobs.append(job)

    bags, rows = [], []
    job_rows = []
    for job in jobs:
        before = len(rows)
        predict(job, mem, bags, rows)
        job_rows.append(len(rows) - before)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "jobs.txt"), "w", encoding="ascii") as f:
        for job, nrows in zip(jobs, job_rows):
            f.write(f"J {job.slot} {job.half} {job.batch} {job.tables} {job.dim // 16 - 1} "
                    f"{job.mode} {job.wide} {job.out_bf16} {job.dense_first} {job.dense_bf16} "
                    f"{job.hot_lookup} "
                    f"{job.dense_addr:x} {job.out_addr:x} {nrows} {job.overlap} "
                    f"{job.backward}\n")
            for table in job.table_list:
                f.write(f"T {table.base:x} {table.rows:x} {table.fmt} {table.index_addr:x} "
                        f"{table.offset_addr:x} {table.weight_addr:x}\n")
    with open(os.path.join(args.out, "mem.txt"), "w", encoding="ascii") as f:
        for beat in sorted(mem.beats):
            data = int.from_bytes(bytes(mem.beats[beat]), "little")
            f.write(f"M {beat:x} {data:0128x}\n")
    with open(os.path.join(args.out, "errors.txt"), "w", encoding="ascii") as f:
        for beat in sorted(mem.errors):
            f.write(f"E {beat:x}\n")
    with open(os.path.join(args.out, "bags.txt"), "w", encoding="ascii") as f:
        for b in bags:
            f.write(f"B {b['job']} {b['sample']} {b['last_sample']} {b['last_feature']} "
                    f"{b['dim']} {b['out_bf16']} {b['dense_first']} {b['feature']} {b['fmt']} "
                    f"{b['mode']} {b['rows']:x} {b['recip']:08x} {b['poison']} {b['err']} "
                    f"{b['port']}\n")
    with open(os.path.join(args.out, "rows.txt"), "w", encoding="ascii") as f:
        for r in rows:
            f.write(f"R {r['bag']} {r['last_of_bag']} {r['addr']:x} {r['fmt']} {r['dim']} "
                    f"{r['hot_lookup']} {r['beats']} {r['poison']} "
                    f"{r['err']} {r['weight']:08x} {r['sb_en']} {r['sb_beat']} {r['sb_word']} "
                    f"{r['port']}\n")
    poisoned = sum(b["poison"] for b in bags)
    bad_rows = sum(r["poison"] for r in rows)
    backward = sum(job.backward for job in jobs)
    print(f"idx model: suite {args.suite} seed {args.seed}: {len(jobs)} jobs "
          f"({backward} backward), {len(bags)} bags "
          f"({poisoned} poisoned), {len(rows)} rows ({bad_rows} poisoned), "
          f"{len(mem.errors)} failing beats")


def write_recip(args):
    rng = random.Random(args.seed)
    lengths = list(range(1, 2049))
    for shift in range(5, 32):
        for delta in (-1, 0, 1):
            value = (1 << shift) + delta
            if 1 <= value < (1 << 32):
                lengths.append(value)
    lengths += [rng.randrange(33, 1 << 32) for _ in range(4000)]
    lengths.append((1 << 32) - 1)
    with open(args.out, "w", encoding="ascii") as f:
        for length in lengths:
            f.write(f"{length:x} {recip_bits(length):08x}\n")
    print(f"idx model: {len(lengths)} reciprocal vectors")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", required=True,
                        help="mixed, backward, backward_rateW, fp8, long, big, rate, sweepT_L_W "
                             "or bsweepT_L_W (T tables, length L, W 1 for 8-byte indices, "
                             "gather or backward) or recip")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="output folder, or file for recip")
    args = parser.parse_args()
    if args.suite == "recip":
        write_recip(args)
    else:
        write_suite(args)


if __name__ == "__main__":
    main()
