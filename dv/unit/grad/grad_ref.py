#!/usr/bin/env python3
"""Jobs and expected groups for the gradient collect-side testbench.

The expected values follow the backward scatter-add rules of the interface
specification: float32 arithmetic with the canonical NaN, the group rule with
the set fold of address bits 47:6 and the lowest free way, and the job's bag
errors. Nothing here is taken from the design.
"""

import argparse
import sys

import numpy as np

SUM, MEAN, WSUM = range(3)
ERR_NONE, ERR_OFFSET, ERR_IDX_RANGE, ERR_RD = 0, 3, 4, 5
FP32_QNAN = 0x7FC00000
FP32_ONE = 0x3F800000
LANES = 64
BEAT_BITS = 512
CODEWORD_BITS = 72

FP32_SPECIALS = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF,
                 0x7F800000, 0xFF800000, 0x7FC00001, 0xFFFFFFFF, 0x3F800000]
BF16_SPECIALS = [0x0000, 0x8000, 0x0001, 0x807F, 0x0080, 0x7F7F, 0x7F80, 0xFF80, 0x7F81,
                 0xFFFF, 0x3F80]


def canonical(bits):
    bits = np.asarray(bits, dtype=np.uint32)
    nan = ((bits & 0x7F800000) == 0x7F800000) & ((bits & 0x007FFFFF) != 0)
    return np.where(nan, np.uint32(FP32_QNAN), bits).astype(np.uint32)


def f32_add(a, b):
    with np.errstate(all="ignore"):
        total = np.asarray(a, np.uint32).view(np.float32) + np.asarray(b, np.uint32).view(np.float32)
    return canonical(total.view(np.uint32))


def f32_mul(a, b):
    with np.errstate(all="ignore"):
        product = np.asarray(a, np.uint32).view(np.float32) * np.asarray(b, np.uint32).view(np.float32)
    return canonical(product.view(np.uint32))


def f32_recip(length):
    with np.errstate(all="ignore"):
        value = np.float32(1.0) / np.float32(length)
    return int(np.array([value], np.float32).view(np.uint32)[0])


def set_fold(tag, set_w):
    folded = 0
    for bit in range(42):
        if (tag >> bit) & 1:
            folded ^= 1 << (bit % set_w)
    return folded


def row_words(dim):
    return (dim >> 2) + 1


def dy_beats(dim, bf16):
    return (dim >> 1) + 1 if bf16 else dim + 1


class Build:
    def __init__(self, words, sets, ways, ports, d_max):
        self.words, self.sets, self.ways, self.ports, self.d_max = words, sets, ways, ports, d_max
        self.set_w = sets.bit_length() - 1


class Entry:
    def __init__(self, index, tag, word, sample, feature, words):
        self.index, self.tag, self.word = index, tag, word
        self.sample, self.feature = sample, feature
        self.data = [np.zeros(LANES, np.uint32) for _ in range(words)]
        self.state = ["clean"] * words
        self.poison = False


class Groups:
    """Group rule of the collect side, with the ECC state of every word."""

    def __init__(self, build, dim):
        self.build, self.dim, self.words = build, dim, row_words(dim)
        self.half = 0
        self.closes = []
        self.contrib = self.merged = self.corrected = self.uncorrected = 0
        self.inject = None
        self.open_group()

    def open_group(self):
        self.entries = {}
        self.order = []
        self.sets = {}
        self.fill = 0

    def close(self, last):
        for entry in self.order:
            for word in range(self.words):
                if entry.state[word] == "single":
                    self.corrected += 1
                elif entry.state[word] == "double":
                    self.uncorrected += 1
        self.closes.append((self.half, list(self.order), last))

    def contribute(self, tag, coef, sample, feature):
        self.contrib += 1
        entry = self.entries.get(tag)
        if entry is None:
            group_set = set_fold(tag, self.build.set_w)
            used = self.sets.setdefault(group_set, [])
            if len(used) >= self.build.ways or self.fill + self.words > self.build.words:
                self.close(False)
                self.half ^= 1
                self.open_group()
                used = self.sets.setdefault(group_set, [])
            entry = Entry(len(self.order), tag, self.fill, sample, feature, self.words)
            used.append(tag)
            self.fill += self.words
            self.order.append(entry)
            self.entries[tag] = entry
            for word in range(self.words):
                entry.data[word] = coef[word].copy()
        else:
            self.merged += 1
            for word in range(self.words):
                if entry.state[word] == "single":
                    self.corrected += 1
                elif entry.state[word] == "double":
                    self.uncorrected += 1
                    entry.poison = True
                entry.state[word] = "clean"
                entry.data[word] = f32_add(entry.data[word], coef[word])
        if self.inject is not None:
            entry.state[0] = "double" if self.inject else "single"
            self.inject = None

    def finish(self):
        if self.order or not self.closes:
            self.close(True)
        else:
            half, order, _ = self.closes[-1]
            self.closes[-1] = (half, order, True)


class Job:
    def __init__(self, name, build, rng, batch, tables, dim, mode, bf16):
        self.name, self.build, self.rng = name, build, rng
        dim = min(dim, build.d_max // 16 - 1)
        self.batch, self.tables, self.dim, self.mode, self.bf16 = batch, tables, dim, mode, bf16
        self.d = (dim + 1) * 16
        self.pitch = dy_beats(dim, bf16)
        self.dense = 0x4000_0000 + int(rng.integers(0, 1 << 12)) * 64
        self.bases = [0x10_0000_0000 + t * 0x100_0000 for t in range(tables + 1)]
        self.bags = {}
        self.dy_err = set()
        self.dy = self.make_dy()
        self.expect_stall = False

    def make_dy(self):
        beats = []
        count = self.batch * self.tables
        for _ in range(count):
            if self.bf16:
                values = self.rng.integers(0, 1 << 16, self.pitch * 32, dtype=np.uint64)
                normal = self.rng.standard_normal(self.d).astype(np.float32).view(np.uint32) >> 16
                values[:self.d] = normal
                for lane in self.rng.integers(0, self.d, 3):
                    values[lane] = BF16_SPECIALS[int(self.rng.integers(len(BF16_SPECIALS)))]
                words = [int(v) for v in values]
                for beat in range(self.pitch):
                    beats.append(sum(words[beat * 32 + k] << (16 * k) for k in range(32)))
            else:
                values = self.rng.integers(0, 1 << 32, self.pitch * 16, dtype=np.uint64)
                normal = self.rng.standard_normal(self.d).astype(np.float32).view(np.uint32)
                values[:self.d] = normal
                for lane in self.rng.integers(0, self.d, 3):
                    values[lane] = FP32_SPECIALS[int(self.rng.integers(len(FP32_SPECIALS)))]
                words = [int(v) for v in values]
                for beat in range(self.pitch):
                    beats.append(sum(words[beat * 16 + k] << (32 * k) for k in range(16)))
        return beats

    def dy_vector(self, sample, feature):
        first = (sample * self.tables + feature - 1) * self.pitch
        lanes = np.zeros(4 * LANES, np.uint32)
        for element in range(self.d):
            if self.bf16:
                beat, offset = divmod(element, 32)
                bits = (self.dy[first + beat] >> (16 * offset)) & 0xFFFF
                lanes[element] = bits << 16
            else:
                beat, offset = divmod(element, 16)
                lanes[element] = (self.dy[first + beat] >> (32 * offset)) & 0xFFFFFFFF
        return canonical(lanes)

    def row_addr(self, feature, index):
        return self.bases[feature] + index * self.d * 4


def weight_value(rng):
    if rng.random() < 0.05:
        return FP32_SPECIALS[int(rng.integers(len(FP32_SPECIALS)))]
    return int(np.array([rng.standard_normal()], np.float32).view(np.uint32)[0])


def run_job(job, out, plan):
    """plan: list per (feature, sample) of bag dicts with rows [(index or addr, poison, err, weight)]."""
    groups = Groups(job.build, job.dim)
    words = row_words(job.dim)
    lines = []
    status = {"errs": 0, "first": None, "poisoned": 0}
    mask = np.array([lane < job.d for lane in range(4 * LANES)])
    for feature in range(1, job.tables + 1):
        for sample in range(job.batch):
            bag = plan.get((sample, feature), {"rows": [], "poison": 0, "err": 0})
            rows = bag["rows"]
            length = sum(1 for row in rows if row.get("inject") is None)
            recip = f32_recip(length) if job.mode == MEAN and length and not bag["poison"] else FP32_ONE
            lines.append("bag %d %d %d %08x %d %d %d" % (
                sample, feature, length, recip, bag["poison"], bag["err"] if bag["poison"] else 0,
                int(sample == job.batch - 1)))
            causes = []
            if bag["poison"]:
                causes.append(bag["err"])
            first = (sample * job.tables + feature - 1) * job.pitch
            dy_error = length and not bag["poison"] and any(
                first + beat in job.dy_err for beat in range(job.pitch))
            if dy_error:
                causes.append(ERR_RD)
            dy = job.dy_vector(sample, feature)
            for row in rows:
                if row.get("inject") is not None:
                    lines.append("inject %d %d %d %d" % row["inject"])
                    groups.inject = row["inject"][0]
                    continue
                addr = row["addr"]
                lines.append("row %012x %08x %d %d" % (addr, row["weight"], row["poison"],
                                                      row["err"] if row["poison"] else 0))
                if row["poison"]:
                    causes.append(row["err"])
                if row["poison"] or bag["poison"] or dy_error:
                    continue
                if job.mode == SUM:
                    coef = dy.copy()
                elif job.mode == MEAN:
                    coef = f32_mul(dy, np.uint32(recip))
                else:
                    coef = f32_mul(dy, np.uint32(row["weight"]))
                coef = np.where(mask, coef, np.uint32(0)).astype(np.uint32)
                groups.contribute(addr >> 6, [coef[w * LANES:(w + 1) * LANES] for w in range(words)],
                                  sample, feature)
            if causes:
                code = min(causes)
                status["errs"] |= 1 << (code - 1)
                status["poisoned"] += 1
                key = (sample, feature, code)
                if status["first"] is None or key < status["first"]:
                    status["first"] = key
    groups.finish()

    out.write("job %s %d %d %d %d %d %012x %d\n" % (
        job.name, job.batch, job.tables, job.dim, job.mode, job.bf16, job.dense,
        int(job.expect_stall)))
    for index, beat in enumerate(job.dy):
        out.write("dy %d %d %0128x\n" % (index, int(index in job.dy_err), beat))
    for line in lines:
        out.write(line + "\n")
    for half, order, last in groups.closes:
        out.write("close %d %d %d\n" % (half, len(order), int(last)))
        for entry in order:
            out.write("entry %011x %d %d %d %d\n" % (entry.tag, entry.word, entry.sample,
                                                     entry.feature, int(entry.poison)))
            for word in range(words):
                ue = int(entry.state[word] == "double")
                check = int(not ue and not entry.poison)
                data = 0
                for lane in range(LANES):
                    data |= int(entry.data[word][lane]) << (32 * lane)
                out.write("word %d %d %0512x\n" % (ue, check, data))
    first = status["first"] or (0, 0, 0)
    out.write("end %d %d %d %d %d %d %d %d %d\n" % (
        status["errs"], first[2], first[0], first[1], status["poisoned"], groups.contrib,
        groups.merged, groups.corrected, groups.uncorrected))
    return groups


def simple_row(job, feature, index, weight=None):
    return {"addr": job.row_addr(feature, index), "poison": 0, "err": 0,
            "weight": weight if weight is not None else weight_value(job.rng)}


def job_repeats(build, rng, out):
    """Repeats back to back and three lookups apart."""
    job = Job("repeats", build, rng, batch=3, tables=2, dim=7, mode=SUM, bf16=0)
    job.expect_stall = True
    plan = {}
    plan[(0, 1)] = {"rows": [simple_row(job, 1, i) for i in (5, 5, 5, 9)], "poison": 0, "err": 0}
    plan[(1, 1)] = {"rows": [simple_row(job, 1, i) for i in (5, 11, 12, 5, 13, 14, 15, 9)],
                    "poison": 0, "err": 0}
    plan[(2, 1)] = {"rows": [simple_row(job, 1, i) for i in (20, 21, 20, 21, 20)],
                    "poison": 0, "err": 0}
    plan[(0, 2)] = {"rows": [simple_row(job, 2, i) for i in (1, 2, 3, 1, 1, 2)], "poison": 0,
                    "err": 0}
    plan[(2, 2)] = {"rows": [simple_row(job, 2, i) for i in (3, 3)], "poison": 0, "err": 0}
    run_job(job, out, plan)


def job_full_set(build, rng, out, position):
    """Two closes by a full set, each followed by a hit on a row of the closing group
    position rows later. The second close waits for the flush of the first group."""
    job = Job("full_set%d" % position, build, rng, batch=2, tables=1, dim=0, mode=SUM, bf16=0)
    by_set = {}
    for index in range(8192):
        tag = job.row_addr(1, index) >> 6
        by_set.setdefault(set_fold(tag, build.set_w), []).append(index)
    sets = sorted(by_set)
    rng.shuffle(sets)
    closing = sets[:2]
    fillers = [index for group_set in sets[2:] for index in by_set[group_set][:build.ways]]
    plan = {}
    for sample, group_set in enumerate(closing):
        picks = [by_set[group_set].pop() for _ in range(build.ways + 1)]
        rows = [simple_row(job, 1, i) for i in picks]
        rows += [simple_row(job, 1, fillers[k]) for k in range(position - 1)]
        rows.append(simple_row(job, 1, picks[0]))
        rows.append(simple_row(job, 1, picks[-1]))
        plan[(sample, 1)] = {"rows": rows, "poison": 0, "err": 0}
    run_job(job, out, plan)


def job_full_words(build, rng, out):
    """Closes by full words at the largest D."""
    dim = build.d_max // 16 - 1
    job = Job("full_words", build, rng, batch=4, tables=2, dim=dim, mode=WSUM, bf16=0)
    plan = {}
    for feature in (1, 2):
        for sample in range(job.batch):
            count = int(rng.integers(3, 12))
            rows = [simple_row(job, feature, int(rng.integers(0, 40))) for _ in range(count)]
            plan[(sample, feature)] = {"rows": rows, "poison": 0, "err": 0}
    run_job(job, out, plan)


def job_errors(build, rng, out):
    """Empty and poisoned bags, poisoned rows and a failed dY read, in mean mode with BF16 dY."""
    job = Job("errors", build, rng, batch=5, tables=3, dim=4, mode=MEAN, bf16=1)
    plan = {}
    for feature in range(1, 4):
        for sample in range(job.batch):
            count = int(rng.integers(0, 7))
            rows = [simple_row(job, feature, int(rng.integers(0, 30))) for _ in range(count)]
            plan[(sample, feature)] = {"rows": rows, "poison": 0, "err": 0}
    plan[(1, 1)] = {"rows": [], "poison": 1, "err": ERR_OFFSET}
    plan[(3, 2)] = {"rows": [], "poison": 1, "err": ERR_RD}
    plan[(4, 1)] = {"rows": [simple_row(job, 1, 3)], "poison": 1, "err": ERR_OFFSET}
    plan[(2, 1)]["rows"] = [simple_row(job, 1, 4), simple_row(job, 1, 5)]
    plan[(2, 1)]["rows"][1].update(poison=1, err=ERR_IDX_RANGE, addr=job.bases[1])
    plan[(0, 3)]["rows"] = [simple_row(job, 3, 4), simple_row(job, 3, 6), simple_row(job, 3, 4)]
    plan[(0, 3)]["rows"][0].update(poison=1, err=ERR_RD, addr=job.bases[3])
    plan[(0, 3)]["rows"][1].update(poison=1, err=ERR_IDX_RANGE, addr=job.bases[3])
    plan[(1, 2)]["rows"] = [simple_row(job, 2, 7), simple_row(job, 2, 8)]
    first = (1 * job.tables + 2 - 1) * job.pitch
    job.dy_err.add(first + job.pitch - 1)
    run_job(job, out, plan)


def job_inject(build, rng, out):
    """Single and double flips into words hit again before the flush, and into words that are not."""
    job = Job("inject", build, rng, batch=2, tables=1, dim=5, mode=SUM, bf16=1)
    plan = {}
    rows = []
    rows.append({"inject": (1, int(rng.integers(0, 64)), int(rng.integers(64, 72)), 3)})
    rows += [simple_row(job, 1, 1), simple_row(job, 1, 2), simple_row(job, 1, 1)]
    rows.append({"inject": (0, int(rng.integers(0, 72)), 0, 30)})
    rows += [simple_row(job, 1, 3), simple_row(job, 1, 4), simple_row(job, 1, 3)]
    plan[(0, 1)] = {"rows": rows, "poison": 0, "err": 0}
    rows = []
    rows.append({"inject": (1, 5, 70, 0)})
    rows += [simple_row(job, 1, 6), simple_row(job, 1, 7)]
    rows.append({"inject": (0, 71, 0, 31)})
    rows += [simple_row(job, 1, 8), simple_row(job, 1, 6)]
    rows.append({"inject": (1, 10, 11, 16)})
    rows += [simple_row(job, 1, 6), simple_row(job, 1, 9)]
    plan[(1, 1)] = {"rows": rows, "poison": 0, "err": 0}
    run_job(job, out, plan)


def job_empty(build, rng, out):
    """A job with no contribution at all."""
    job = Job("empty", build, rng, batch=3, tables=2, dim=3, mode=SUM, bf16=0)
    plan = {(1, 2): {"rows": [], "poison": 1, "err": ERR_OFFSET}}
    run_job(job, out, plan)


def job_dim(build, rng, out, dim):
    """One small job at every D, so every partial last word is written whole."""
    job = Job("dim%d" % ((dim + 1) * 16), build, rng, batch=2, tables=1, dim=dim,
              mode=int(rng.integers(0, 3)), bf16=int(rng.integers(0, 2)))
    plan = {}
    for sample in range(job.batch):
        rows = [simple_row(job, 1, int(rng.integers(0, 6))) for _ in range(int(rng.integers(1, 6)))]
        plan[(sample, 1)] = {"rows": rows, "poison": 0, "err": 0}
    run_job(job, out, plan)


def job_random(build, rng, out, number):
    dim = int(rng.integers(0, build.d_max // 16))
    mode = int(rng.integers(0, 3))
    bf16 = int(rng.integers(0, 2))
    tables = int(rng.integers(1, 4))
    job = Job("random%d" % number, build, rng, batch=int(rng.integers(2, 7)), tables=tables,
              dim=dim, mode=mode, bf16=bf16)
    if rng.random() < 0.5 and tables > 1:
        job.bases[2] = job.bases[1]
    hot = int(rng.integers(4, 40))
    plan = {}
    for feature in range(1, tables + 1):
        for sample in range(job.batch):
            count = int(rng.integers(0, 16))
            rows = []
            for _ in range(count):
                index = int(rng.integers(0, hot)) if rng.random() < 0.7 else int(rng.integers(0, 5000))
                row = simple_row(job, feature, index)
                if rng.random() < 0.03:
                    row.update(poison=1, err=int(rng.choice([ERR_IDX_RANGE, ERR_RD])),
                               addr=job.bases[feature])
                rows.append(row)
            poison = int(count == 0 and rng.random() < 0.1)
            plan[(sample, feature)] = {"rows": [] if poison else rows, "poison": poison,
                                       "err": ERR_OFFSET if poison else 0}
            if rng.random() < 0.03 and count and not poison:
                first = (sample * tables + feature - 1) * job.pitch
                job.dy_err.add(first + int(rng.integers(0, job.pitch)))
    run_job(job, out, plan)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--words", type=int, required=True)
    parser.add_argument("--sets", type=int, required=True)
    parser.add_argument("--ways", type=int, required=True)
    parser.add_argument("--ports", type=int, required=True)
    parser.add_argument("--d-max", type=int, required=True)
    parser.add_argument("--random-jobs", type=int, default=6)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build = Build(args.words, args.sets, args.ways, args.ports, args.d_max)
    rng = np.random.default_rng(args.seed)
    with open(args.out, "w") as out:
        out.write("build %d %d %d %d %d\n" % (args.words, args.sets, args.ways, args.ports,
                                              args.d_max))
        job_repeats(build, rng, out)
        for position in range(1, 6):
            job_full_set(build, rng, out, position)
        job_full_words(build, rng, out)
        job_errors(build, rng, out)
        job_inject(build, rng, out)
        job_empty(build, rng, out)
        for dim in range(args.d_max // 16):
            job_dim(build, rng, out, dim)
        for number in range(args.random_jobs):
            job_random(build, rng, out, number)
    return 0


if __name__ == "__main__":
    sys.exit(main())
