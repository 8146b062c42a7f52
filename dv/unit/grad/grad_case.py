#!/usr/bin/env python3
# Gradient unit test cases

import argparse
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

# NaN and infinity inputs are drawn on purpose
np.seterr(invalid="ignore", over="ignore")

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import fsh_model as fm  # noqa: E402

BUILDS = {
    "default": fm.Build(),
    "small": fm.Build(num_rd_ports=1, d_max=128, grad_words=32, grad_sets=8, grad_ways=2),
}

ERR_NONE = 0
FP32_ONE = 0x3F800000
REGION = 1 << 22

# Read latency kinds of the testbench
LAT_SHORT = 0
LAT_LONG = 1
LAT_MIXED = 2

DEFAULT_TIMING = {"bag_gap": 30, "row_gap": 30, "rd_ready": 80, "lat": LAT_MIXED, "ow_ready": 80,
                  "b_min": 2, "b_max": 30, "b_hold_pct": 0, "b_hold_min": 300, "b_hold_max": 600,
                  "end_ready": 50}
TIMING_FIELDS = tuple(DEFAULT_TIMING)


class CaseError(Exception):
    pass


class Layout:
    """Regions of the memory image, each in its own 4 MB span at a random 64-byte offset."""

    def __init__(self, rng, base=0x2_0000_0000):
        self.rng = rng
        self.next = base

    def alloc(self, size, page_offset=None):
        offset = int(self.rng.integers(0, 64)) * 64 if page_offset is None else page_offset
        addr = self.next + offset
        self.next += fm.round_up(offset + size, REGION) + REGION
        return addr


def random_values(rng, count, specials):
    values = (rng.standard_normal(count) * 4).astype(np.float32)
    if specials:
        bits = fm.f32_bits(values).copy()
        pick = rng.random(count) < 0.04
        choices = np.array([0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x7F800000, 0xFF800000,
                            0x7FC00000, 0xFFA00001, 0x7F7FFFFF], dtype=np.uint32)
        bits[pick] = rng.choice(choices, pick.sum())
        values = fm.bits_f32(bits)
    return values


def beat_addrs(addr, size):
    first = addr & ~63
    return list(range(first, addr + size, 64))


class JobBuilder:
    """Memory image, index fetch streams and model results of one backward job."""

    def __init__(self, case, spec):
        self.case = case
        self.spec = spec
        self.rng = case.rng
        self.mem = case.mem
        self.build = case.build

    def lay_out(self):
        spec, rng = self.spec, self.rng
        dim = spec["dim"]
        if dim % 16 or not 16 <= dim <= self.build.d_max:
            raise CaseError(f"D {dim} outside the build")
        self.width = 8 if spec.get("idx64", False) else 4
        self.batch = spec["batch"]
        self.tables = []
        for number, tspec in enumerate(spec["tables"]):
            share = tspec.get("share")
            reuse = tspec.get("reuse")
            if share is not None:
                base = self.tables[share]["base"]
                rows = self.tables[share]["rows"]
            elif reuse is not None:
                earlier = self.case.jobs[reuse[0]]
                if earlier.spec["dim"] != dim:
                    raise CaseError("a reused table must keep its D")
                base = earlier.tables[reuse[1]]["base"]
                rows = earlier.tables[reuse[1]]["rows"]
            else:
                rows = tspec["rows"]
                base = tspec.get("base")
                if base is None:
                    base = self.case.layout.alloc(rows * 4 * dim, tspec.get("page_offset"))
                    image = random_values(rng, rows * dim, spec.get("specials", False))
                    self.case.put(base, image.astype("<f4").tobytes())
            bags = tspec["bags"]
            if len(bags) != self.batch:
                raise CaseError(f"table {number + 1} has {len(bags)} bags for a batch of {self.batch}")
            offsets = [0]
            for bag in bags:
                offsets.append(offsets[-1] + len(bag))
            indices = [index for bag in bags for index in bag]
            weights = fm.f32_bits(random_values(rng, max(len(indices), 1), spec.get("specials", False)))
            self.tables.append({"base": base, "rows": rows, "offsets": offsets, "indices": indices,
                                "weights": [int(w) for w in weights]})

        # Faults that change the lists
        for fault in spec.get("faults", []):
            kind = fault[0]
            if kind == "offset_neg":
                _, t, s = fault
                self.tables[t - 1]["offsets"][s] = -1
            elif kind == "offset_dec":
                _, t, s = fault
                offsets = self.tables[t - 1]["offsets"]
                offsets[s + 1] = offsets[s] - 1
            elif kind == "range":
                _, t, position = fault
                table = self.tables[t - 1]
                table["indices"][position] = table["rows"] + int(rng.integers(0, 1000)) \
                    if rng.random() < 0.5 else -1 - int(rng.integers(0, 1000))

        # Lists in the model memory only, since the index fetch reads them
        for table in self.tables:
            entries = len(table["indices"])
            table["offset_addr"] = self.case.layout.alloc(len(table["offsets"]) * self.width)
            table["index_addr"] = self.case.layout.alloc(max(entries, 1) * self.width)
            table["weight_addr"] = self.case.layout.alloc(max(entries, 1) * 4)
            self.case.put(table["offset_addr"], pack_items(table["offsets"], self.width))
            self.case.put(table["index_addr"], pack_items(table["indices"] or [0], self.width))
            self.case.put(table["weight_addr"], pack_items(table["weights"], 4))

        # Gradients
        self.bf16 = spec.get("bf16", False)
        self.pitch = fm.dy_pitch(dim, self.bf16)
        count = self.batch * len(self.tables)
        image = bytearray(rng.integers(0, 256, count * self.pitch, dtype=np.uint8).tobytes())
        for k in range(count):
            values = random_values(rng, dim, spec.get("specials", False))
            if self.bf16:
                data = fm.f32_to_bf16_bits(values).astype("<u2").tobytes()
            else:
                data = values.astype("<f4").tobytes()
            image[k * self.pitch:k * self.pitch + len(data)] = data
        self.dy_addr = self.case.layout.alloc(len(image), spec.get("dy_page_offset"))
        self.case.put(self.dy_addr, bytes(image))

        # Faults that fail reads
        for fault in spec.get("faults", []):
            kind = fault[0]
            if kind in ("offset_rderr", "index_rderr", "weight_rderr"):
                _, t, s = fault
                table = self.tables[t - 1]
                start = table["offsets"][s]
                addr = {"offset_rderr": table["offset_addr"] + s * self.width,
                        "index_rderr": table["index_addr"] + start * self.width,
                        "weight_rderr": table["weight_addr"] + start * 4}[kind]
                self.mem.rd_err[addr & ~63] = fm.RESP_SLVERR
            elif kind == "dy_err":
                _, s, t = fault
                addr = self.dy_addr + (s * len(self.tables) + t - 1) * self.pitch
                beats = beat_addrs(addr, self.pitch)
                self.case.fail_read(beats[int(rng.integers(0, len(beats)))])
            elif kind == "row_err":
                _, t, index = fault
                addr = self.tables[t - 1]["base"] + index * 4 * dim
                beats = beat_addrs(addr, 4 * dim)
                self.case.fail_read(beats[int(rng.integers(0, len(beats)))])

        # Table array for the model
        entries = [fm.TableEntry(base=t["base"], rows=t["rows"], fmt=fm.FMT_FP32, dim=dim,
                                 index_addr=t["index_addr"], offset_addr=t["offset_addr"],
                                 weight_addr=t["weight_addr"]) for t in self.tables]
        self.table_addr = self.case.layout.alloc(len(entries) * fm.TABLE_ENTRY_BYTES)
        self.case.put(self.table_addr, b"".join(fm.pack_table_entry(e) for e in entries))
        flags = spec["mode"] | (fm.FLAG_IDX64 if self.width == 8 else 0) | (fm.FLAG_DENSE_BF16 if self.bf16 else 0)
        self.desc = fm.Descriptor(tag=0, batch=self.batch, tables=len(entries), flags=flags, dim=dim,
                                  dense_addr=self.dy_addr, out_addr=0, table_addr=self.table_addr,
                                  kind=fm.KIND_BACKWARD)

    def streams(self):
        """Bag tokens and row requests as the index fetch sends them, from the memory image."""
        mem, dim, mode = self.mem, self.spec["dim"], self.spec["mode"]
        bits = 8 * self.width
        self.bags = []
        self.rows = []
        self.dy_reads = []
        self.bag_codes = {}
        self.contributing = []
        last = len(self.tables)
        for t, table in enumerate(self.tables, start=1):
            for s in range(self.batch):
                raw, failed = mem.read_items(table["offset_addr"] + s * self.width, 2, self.width)
                bounds = [fm.signed(v, bits) for v in raw]
                offset_err = any(not bad and not 0 <= v < fm.OFFSET_LIMIT for v, bad in zip(bounds, failed)) \
                    or (not any(failed) and bounds[1] < bounds[0])
                read_err = any(failed)
                poison = offset_err or read_err
                err = fm.ERR_OFFSET if offset_err else fm.ERR_RD if read_err else ERR_NONE
                length = 0 if poison else bounds[1] - bounds[0]
                recip = FP32_ONE
                if mode == fm.MODE_MEAN and length:
                    recip = int(np.float32(fm.reciprocal(length)).view(np.uint32))
                self.bags.append((s, int(s == self.batch - 1), t, length, recip, int(poison), err))
                dy_addr = self.dy_addr + (s * last + t - 1) * self.pitch
                codes = {err} if poison else set()
                if poison:
                    self.dy_reads.append((dy_addr, self.pitch // 64, 1))
                if not length:
                    self.bag_codes[(s, t)] = codes
                    continue
                self.dy_reads.append((dy_addr, self.pitch // 64, 0))
                _, dy_failed = mem.read(dy_addr, self.pitch)
                if dy_failed:
                    codes.add(fm.ERR_RD)
                start = bounds[0]
                raw, idx_failed = mem.read_items(table["index_addr"] + start * self.width, length, self.width)
                if mode == fm.MODE_WSUM:
                    weights, wt_failed = mem.read_items(table["weight_addr"] + start * 4, length, 4)
                else:
                    weights, wt_failed = [FP32_ONE] * length, [False] * length
                for k in range(length):
                    index = fm.signed(raw[k], bits)
                    row_err = ERR_NONE
                    if idx_failed[k]:
                        row_err = fm.ERR_RD
                    elif not 0 <= index < table["rows"]:
                        row_err = fm.ERR_IDX_RANGE
                    elif mode == fm.MODE_WSUM and wt_failed[k]:
                        row_err = fm.ERR_RD
                    if row_err:
                        codes.add(row_err)
                        self.rows.append((table["base"], FP32_ONE, 1, row_err))
                    else:
                        self.rows.append((table["base"] + index * 4 * dim, weights[k], 0, ERR_NONE))
                    self.contributing.append(not row_err and not dy_failed)
                self.bag_codes[(s, t)] = codes

    def run_model(self):
        """Run the job in the model with the injections placed before their contributions."""
        engine = self.case.engine
        at = {}
        self.injects = []
        for row, value in self.spec.get("injects", []):
            if not 0 <= row < max(len(self.rows), 1):
                if not self.spec.get("inject_anywhere"):
                    raise CaseError(f"injection at row {row} of a job of {len(self.rows)} rows")
                row %= max(len(self.rows), 1)
            self.injects.append((row, value))
            at.setdefault(sum(self.contributing[:row]), []).append(value)
        self.case.engine.injects = at
        self.case.engine.contributions = 0
        before = list(engine.grad.registers())
        result = fm.JobResult(desc_addr=0)
        result.desc = self.desc
        engine.run_backward(result)
        pending = [v for k, values in at.items() if k >= engine.contributions for v in values]
        for value in pending:
            engine.grad.write_inject(value)
        if result.rejected:
            raise CaseError("the model rejected the job")
        self.result = result
        self.regs_before = before

        # The streams and the model must agree on every bag
        for s, sample_bags in enumerate(result.bags):
            for t, bag in enumerate(sample_bags):
                if t and min(bag.errors, default=0) != min(self.bag_codes[(s, t)], default=0):
                    raise CaseError(f"bag ({s}, {t}): model codes {sorted(bag.errors)}, "
                                    f"streams {sorted(self.bag_codes[(s, t)])}")
        if sum(self.contributing) != result.grad_contrib:
            raise CaseError(f"{sum(self.contributing)} contributing rows, the model took {result.grad_contrib}")


class GradEngine(fm.Engine):
    """Engine that writes GRAD_INJECT before given contributions, as the testbench does."""

    injects = {}
    contributions = 0

    def contribute(self, groups, addr, coef, sample, feature, dim):
        for value in self.injects.get(self.contributions, []):
            self.grad.write_inject(value)
        self.contributions += 1
        super().contribute(groups, addr, coef, sample, feature, dim)


def pack_items(values, width):
    return b"".join((v % (1 << (8 * width))).to_bytes(width, "little") for v in values)


class Case:
    def __init__(self, name, build_name, seed):
        self.name = name
        self.build_name = build_name
        self.build = BUILDS[build_name]
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.mem = fm.Memory()
        self.engine = GradEngine(self.mem, self.build)
        self.layout = Layout(self.rng)
        self.image = set()
        self.new_fail = set()
        self.jobs = []
        self.cleared = [0] * 6
        self.merged_since_clear = False
        self.repeat_since_clear = False

    def put(self, addr, data):
        self.mem.map_region(addr, len(data), self.rng)
        self.mem.write(addr, data)

    def fail_read(self, beat):
        self.mem.rd_err[beat] = fm.RESP_SLVERR
        self.new_fail.add(beat)

    def add_job(self, spec):
        """Lay out a job, run it in the model and keep the beats it adds to the image."""
        job = JobBuilder(self, spec)
        job.lay_out()
        job.streams()

        # Only the gradients and the rows that lookups name go to the testbench
        beats = set(beat_addrs(job.dy_addr, job.batch * len(job.tables) * job.pitch))
        for addr, _, poison, _ in job.rows:
            if not poison:
                beats.update(beat_addrs(addr, 4 * spec["dim"]))
        beats -= self.image
        self.image |= beats
        job.initial = {beat: bytes(self.mem.beats[beat]) for beat in beats}
        job.fails = sorted(self.new_fail)
        self.new_fail = set()
        job.run_model()
        job.regs_after = list(self.engine.grad.registers())
        self.jobs.append(job)
        return job

    def write(self, path):
        lines = [f"case {self.name} {self.build_name} {self.seed} {len(self.jobs)}",
                 "build {} {} {} {} {}".format(self.build.num_rd_ports, self.build.d_max, self.build.grad_words,
                                               self.build.grad_sets, self.build.grad_ways)]

        for number, job in enumerate(self.jobs):
            lines += self.job_lines(number, job)
        lines.append("end")
        with open(path, "w") as f:
            f.write("\n".join(lines) + "\n")

    def job_lines(self, number, job):
        spec, result, rng = job.spec, job.result, self.rng
        dim = spec["dim"]
        beats = dim // 16
        timing = dict(DEFAULT_TIMING)
        timing.update(spec.get("timing", {}))
        clear = bool(spec.get("clear", number == 0))
        slot = int(rng.integers(0, 4))
        half = int(rng.integers(0, 2))
        lines = []

        # Beats that the job adds to the image, and those that fail
        for beat in sorted(job.initial):
            lines.append(f"mem {beat:012x} {job.initial[beat][::-1].hex()}")
        for beat in job.fails:
            lines.append(f"rderr {beat:012x}")
        lines += [f"job {number} {slot} {job.batch} {len(job.tables)} {dim // 16 - 1} {spec['mode']} "
                 f"{int(job.width == 8)} {int(job.bf16)} {half} {job.dy_addr:012x} {int(clear)} "
                 f"{len(job.bags)} {len(job.rows)}",
                 "timing " + " ".join(str(timing[name]) for name in TIMING_FIELDS)]
        for s, last, t, length, recip, poison, err in job.bags:
            lines.append(f"bag {s} {last} {t} {length:x} {recip:08x} {poison} {err}")
        for addr, weight, poison, err in job.rows:
            lines.append(f"row {addr:012x} {weight:08x} {poison} {err}")
        for row, value in job.injects:
            lines.append(f"inject {row} {value:06x}")
        for addr, count, optional in job.dy_reads:
            lines.append(f"dyread {addr:012x} {count} {optional}")

        # Row reads in group order with the writes of the row they must follow
        written = {}
        repeated = False
        seen = set()
        for number_group, group in enumerate(result.grad_groups):
            for entry in group.entries:
                repeated |= entry.addr in seen
                seen.add(entry.addr)
                lines.append(f"rowread {entry.addr:012x} {beats} {written.get(entry.addr, 0)} {int(entry.poison)}")
            for write in result.grad_writes:
                if write.group == number_group:
                    written[write.addr] = written.get(write.addr, 0) + 1

        # Row writes, held when the row is read again in a later group
        later = {}
        for number_group, group in enumerate(result.grad_groups):
            for entry in group.entries:
                later.setdefault(entry.addr, []).append(number_group)
        for write in result.grad_writes:
            hold = 0
            if spec.get("hold_repeats") and any(g > write.group for g in later[write.addr]):
                hold = spec["hold_repeats"]
            lines.append(f"write {write.addr:012x} {beats} {write.sample} {write.feature} {hold}")
            for k in range(beats):
                lines.append("data " + write.data[64 * k:64 * k + 64][::-1].hex())

        # Status and counters since the last clear
        c = result.completion
        lines.append(f"status {c.errors & 0x7f:02x} {c.code} {c.sample_min} {c.feature} {c.poisoned}")
        if clear:
            self.cleared = list(job.regs_before)
            self.merged_since_clear = False
            self.repeat_since_clear = False
        self.merged_since_clear |= result.grad_merged > 0
        self.repeat_since_clear |= repeated
        regs = [now - then for now, then in zip(job.regs_after, self.cleared)]
        hold_min = int(spec.get("expect_holds", False))
        lines.append("counters " + " ".join(str(v) for v in regs) +
                     f" {int(not self.merged_since_clear)} {int(not self.repeat_since_clear)} {hold_min}")
        lines.append("endjob")
        print(f"grad_case: {self.name} job {number}: B {job.batch} T {len(job.tables)} D {dim} mode {spec['mode']} "
              f"{'bf16' if job.bf16 else 'fp32'} dY, {len(job.bags)} bags, {len(job.rows)} rows, "
              f"{result.grad_contrib} contributions, {result.grad_merged} merged, "
              f"{len(result.grad_groups)} groups (closes: {result.grad_closes['set']} set, "
              f"{result.grad_closes['words']} words, {result.grad_close_hits} close hits), "
              f"{len(result.grad_writes)} rows written, first error {c.code}, poisoned {c.poisoned}")
        return lines


# Bags and rows

def random_bags(rng, batch, rows, hot=(), hot_share=0.0, length=(0, 8)):
    """Bags of random length that draw a share of their lookups from a few hot rows."""
    bags = []
    for _ in range(batch):
        count = int(rng.integers(length[0], length[1] + 1))
        bag = []
        for _ in range(count):
            if hot and rng.random() < hot_share:
                bag.append(int(rng.choice(hot)))
            else:
                bag.append(int(rng.integers(0, rows)))
        bags.append(bag)
    return bags


def same_set_rows(build, base, dim, rows, count, skip=0):
    """The first count row indices whose address falls in the grad set of the row at skip."""
    target = fm.grad_set(base + skip * 4 * dim, build.grad_sets)
    found = [index for index in range(skip, rows) if fm.grad_set(base + index * 4 * dim, build.grad_sets) == target]
    if len(found) < count:
        raise CaseError(f"only {len(found)} rows of {rows} in one set")
    return found[:count]


def spread_rows(build, base, dim, rows, count, start=0):
    """count row indices from start on whose sets take turns, so that no set fills early."""
    by_set = {}
    for index in range(start, rows):
        by_set.setdefault(fm.grad_set(base + index * 4 * dim, build.grad_sets), []).append(index)
    picked = []
    while len(picked) < count:
        moved = False
        for key in sorted(by_set):
            if by_set[key] and len(picked) < count:
                picked.append(by_set[key].pop(0))
                moved = True
        if not moved:
            raise CaseError("too few rows to spread")
    return picked


def inject_value(bits, codeword):
    value = bits[0] | (bits[-1] << 8) | fm.GRAD_INJECT_ARM | (codeword << 18)
    if len(bits) == 2:
        value |= fm.GRAD_INJECT_TWO
    return value


def pick_dim(rng, build):
    return 16 * int(rng.integers(1, build.d_max // 16 + 1))


def fixed_table(case, dim, rows, page_offset=None):
    """A table laid out ahead of its job, so that a case can pick rows by their address."""
    base = case.layout.alloc(rows * 4 * dim, page_offset)
    case.put(base, random_values(case.rng, rows * dim, False).astype("<f4").tobytes())
    return base


# Cases

def case_modes(case):
    """Every mode with both gradient formats, hot rows in and across bags and tables."""
    rng, build = case.rng, case.build
    for number, (mode, bf16) in enumerate([(m, b) for m in (fm.MODE_SUM, fm.MODE_MEAN, fm.MODE_WSUM)
                                           for b in (False, True)]):
        dim = pick_dim(rng, build)
        batch = int(rng.integers(3, 9))
        rows = int(rng.integers(40, 400))
        hot = [int(v) for v in rng.integers(0, rows, 6)]
        tables = [{"rows": rows, "bags": random_bags(rng, batch, rows, hot, 0.5)}]
        if number % 2:
            tables.append({"share": 0, "bags": random_bags(rng, batch, rows, hot, 0.5)})
        tables.append({"rows": int(rng.integers(20, 200)), "bags": random_bags(rng, batch, 50, (), 0.0)})
        case.add_job({"dim": dim, "batch": batch, "mode": mode, "bf16": bf16, "idx64": bool(number == 3),
                      "specials": number >= 4, "tables": tables, "clear": number in (0, 3),
                      "timing": {"lat": number % 3}})


def case_repeat(case):
    """A row repeated back to back and three lookups apart, with no gaps in the streams."""
    build = case.build
    fast = {"bag_gap": 0, "row_gap": 0, "rd_ready": 100, "lat": LAT_SHORT, "ow_ready": 100}
    for dim in (16, build.d_max):
        a, b, c, d, e = 3, 10, 11, 12, 13
        bags = [[a, a, a, b, c, a, d, e, b, a, a], [a, b, c, a, d, e, a], [a], [c, c, d, d, c, d]]
        case.add_job({"dim": dim, "batch": 4, "mode": fm.MODE_WSUM, "tables": [{"rows": 64, "bags": bags},
                      {"share": 0, "bags": [[a, a], [b, a, b], [], [a]]}], "clear": True, "timing": fast})


def case_close_set(case):
    """A set filled past its ways, each close followed at once by a row of the closing group."""
    rng, build = case.rng, case.build
    ways = build.grad_ways
    for dim, timing in ((16, {"lat": LAT_SHORT, "row_gap": 0, "bag_gap": 0}), (64, {})):
        rows = 4096
        base = fixed_table(case, dim, rows)
        fill = same_set_rows(build, base, dim, rows, 3 * ways + 3, skip=int(rng.integers(0, 64)))
        bags = []
        for round_ in range(3):
            group = fill[round_ * (ways + 1):(round_ + 1) * (ways + 1)]
            bags.append(group[:ways] + [group[ways], group[0]])
            bags.append([group[1], group[ways], group[0], group[2 % ways]])
        case.add_job({"dim": dim, "batch": len(bags), "mode": fm.MODE_SUM, "bf16": dim == 64,
                      "tables": [{"rows": rows, "base": base, "bags": bags}], "clear": True, "timing": timing})


def case_close_words(case):
    """More distinct rows than the words of a group hold, spread over the sets."""
    rng, build = case.rng, case.build
    dim = build.d_max
    words = fm.grad_row_words(dim)
    entries = build.grad_words // words
    rows = 4096
    base = fixed_table(case, dim, rows)
    picked = spread_rows(build, base, dim, rows, 2 * entries + 3, start=int(rng.integers(0, 100)))
    bags = [picked[k:k + 7] for k in range(0, len(picked), 7)]
    bags[-1] = bags[-1] + [picked[0], picked[entries]]
    case.add_job({"dim": dim, "batch": len(bags), "mode": fm.MODE_MEAN, "tables": [{"rows": rows, "base": base,
                  "bags": bags}], "clear": True})


def case_halves(case):
    """Many groups in turn on both halves, hot rows in consecutive groups, reads slow and fast."""
    rng, build = case.rng, case.build
    for number, dim in enumerate((build.d_max, 32)):
        batch = 16
        rows = 3000
        hot = [int(v) for v in rng.integers(0, rows, 4)]
        tables = [{"rows": rows, "bags": random_bags(rng, batch, rows, hot, 0.3, (4, 12))} for _ in range(2)]
        case.add_job({"dim": dim, "batch": batch, "mode": fm.MODE_WSUM if number else fm.MODE_SUM,
                      "bf16": bool(number), "tables": tables, "clear": True,
                      "timing": {"lat": LAT_LONG if number else LAT_MIXED}})


def case_errors(case):
    """Bag and row faults of every kind, with the lookups of faulty bags that still contribute."""
    rng, build = case.rng, case.build
    dim = 16 * int(rng.integers(1, min(build.d_max, 96) // 16 + 1))
    batch = 8
    rows = 200
    hot = [int(v) for v in rng.integers(0, rows, 5)]
    tables = [{"rows": rows, "bags": random_bags(rng, batch, rows, hot, 0.5, (2, 6))} for _ in range(3)]
    for t in range(3):
        for s in range(batch):
            if not tables[t]["bags"][s]:
                tables[t]["bags"][s] = [hot[0]]
    positions = [sum(len(b) for b in tables[1]["bags"][:s]) for s in range(batch)]
    faults = [("offset_neg", 1, 2), ("offset_dec", 2, 4), ("offset_rderr", 3, 6), ("range", 2, positions[1]),
              ("range", 1, 0), ("index_rderr", 3, 1), ("weight_rderr", 1, 5), ("dy_err", 3, 2),
              ("dy_err", 0, 3), ("row_err", 1, hot[1]), ("row_err", 2, hot[2])]
    case.add_job({"dim": dim, "batch": batch, "mode": fm.MODE_WSUM, "tables": tables, "faults": faults,
                  "clear": True})

    # Only destination rows fail, so the first error is a row error
    tables = [{"rows": rows, "bags": random_bags(rng, 4, rows, hot, 0.7, (1, 5))}]
    case.add_job({"dim": dim, "batch": 4, "mode": fm.MODE_SUM, "bf16": True, "tables": tables,
                  "faults": [("row_err", 1, hot[3]), ("row_err", 1, hot[4])], "clear": False})


def case_inject(case):
    """Flips into new entries and into sums, in data and check bits, found in the loop or at the flush."""
    build = case.build
    for dim in (16, min(build.d_max, 128)):
        a, b, c = 5, 6, 7
        bags = [[a, b, c], [a, a, 9], [b, 11, 12], [c, 13], [14, 15, a], [b, 16]]
        injects = [(0, inject_value([3], 0)),                 # single flip into a's first word
                   (3, inject_value([10, 40], 5)),            # double flip into the sum of a
                   (6, inject_value([64], 31)),               # check bit of b's sum
                   (9, inject_value([70, 2], 17)),            # double, check and data, into c's sum
                   (11, inject_value([100], 4)),              # no bit of the codeword, ARM clears
                   (12, inject_value([20, 20], 9))]           # the same bit twice is one flip
        case.add_job({"dim": dim, "batch": len(bags), "mode": fm.MODE_SUM,
                      "tables": [{"rows": 64, "bags": bags}], "injects": injects, "clear": True})

    # A flip armed in a job without contributions lands in the next job
    case.add_job({"dim": 32, "batch": 2, "mode": fm.MODE_MEAN, "tables": [{"rows": 16, "bags": [[], []]}],
                  "injects": [(0, inject_value([1, 2], 30))], "clear": True})
    case.add_job({"dim": 32, "batch": 2, "mode": fm.MODE_SUM, "tables": [{"rows": 16, "bags": [[4], [4, 5]]}],
                  "clear": False})


def case_inject_sum(case):
    """Double flips into the result of an addition, found at the flush or by the next addition."""
    a, b = 5, 6
    flip = inject_value([1, 2], 0)
    for bags, row in (([[a, b], [a]], 2),           # found at the flush
                      ([[a], [a]], 1),              # the row before is the same row
                      ([[a, b], [a, b], [a]], 2),   # found by an addition two lookups later
                      ([[a, b], [a], [a]], 2)):     # found by the next lookup, the same row
        case.add_job({"dim": 16, "batch": len(bags), "mode": fm.MODE_SUM,
                      "tables": [{"rows": 16, "bags": bags}], "injects": [(row, flip)], "clear": True})


def case_hold(case):
    """Rows in consecutive groups whose writes keep their B responses for hundreds of cycles."""
    rng, build = case.rng, case.build
    ways = build.grad_ways
    dim = 32
    rows = 4096
    base = fixed_table(case, dim, rows)
    fill = same_set_rows(build, base, dim, rows, ways + 2, skip=int(rng.integers(0, 64)))
    other = spread_rows(build, base, dim, rows, 4, start=2000)
    bags = [fill[:ways] + [fill[ways]], [fill[0], fill[1], other[0]], [fill[ways + 1], fill[2 % ways], other[1]],
            [fill[0], other[2]]]
    case.add_job({"dim": dim, "batch": len(bags), "mode": fm.MODE_SUM, "tables": [{"rows": rows, "base": base,
                  "bags": bags}], "clear": True, "hold_repeats": 400, "expect_holds": True,
                  "timing": {"lat": LAT_SHORT, "rd_ready": 100, "ow_ready": 100}})


def case_empty(case):
    """Empty bags in mean mode, a job of poisoned bags only, and a job with no bag rows at all."""
    bags = [[], [3], [], [3, 4], []]
    case.add_job({"dim": 48, "batch": 5, "mode": fm.MODE_MEAN, "tables": [{"rows": 8, "bags": bags}], "clear": True})
    case.add_job({"dim": 16, "batch": 3, "mode": fm.MODE_SUM, "tables": [{"rows": 8, "bags": [[1], [2], [3]]}],
                  "faults": [("offset_neg", 1, 1), ("range", 1, 0), ("dy_err", 2, 1)], "clear": False})
    case.add_job({"dim": 16, "batch": 1, "mode": fm.MODE_WSUM, "tables": [{"rows": 8, "bags": [[]]}] * 2,
                  "clear": False})


def case_random(case):
    """Random jobs with faults, flips and timing."""
    rng, build = case.rng, case.build
    for number in range(3):
        dim = pick_dim(rng, build)
        batch = int(rng.integers(2, 12))
        tables = []
        for t in range(int(rng.integers(1, 4))):
            if t and rng.random() < 0.3:
                tables.append({"share": 0, "bags": random_bags(rng, batch, tables[0]["rows"] if "rows" in tables[0]
                                                                else 100, (), 0.0)})
                continue
            rows = int(rng.integers(10, 2000))
            hot = [int(v) for v in rng.integers(0, rows, 8)]
            tables.append({"rows": rows, "bags": random_bags(rng, batch, rows, hot, 0.5, (0, 10))})
        faults = []
        if rng.random() < 0.5:
            for _ in range(int(rng.integers(1, 4))):
                t = int(rng.integers(1, len(tables) + 1))
                s = int(rng.integers(0, batch))
                kind = str(rng.choice(["range", "dy_err", "offset_dec", "index_rderr"]))
                bag_rows = tables[t - 1]["bags"]
                if kind == "range":
                    total = sum(len(b) for b in bag_rows)
                    if total:
                        faults.append(("range", t, int(rng.integers(0, total))))
                elif kind == "offset_dec" and s + 1 < batch:
                    faults.append(("offset_dec", t, s))
                elif kind == "index_rderr" and bag_rows[s]:
                    faults.append(("index_rderr", t, s))
                elif kind == "dy_err":
                    faults.append(("dy_err", s, t))
        injects = []
        lookups = sum(len(b) for t in tables for b in t["bags"])
        if lookups and rng.random() < 0.5:
            bits = [int(rng.integers(0, 72))] if rng.random() < 0.5 else [int(v) for v in rng.integers(0, 72, 2)]
            injects.append((int(rng.integers(0, lookups)), inject_value(bits, int(rng.integers(0, 32)))))
        timing = {"lat": int(rng.integers(0, 3)), "bag_gap": int(rng.integers(0, 60)),
                  "row_gap": int(rng.integers(0, 60)), "rd_ready": int(rng.integers(30, 101)),
                  "ow_ready": int(rng.integers(20, 101)), "b_hold_pct": int(rng.choice([0, 0, 20]))}
        spec = {"dim": dim, "batch": batch, "mode": int(rng.integers(0, 3)), "bf16": bool(rng.random() < 0.5),
                "idx64": bool(rng.random() < 0.3), "specials": bool(rng.random() < 0.3), "tables": tables,
                "faults": faults, "injects": injects, "inject_anywhere": True,
                "clear": bool(number == 0 or rng.random() < 0.5),
                "timing": timing}
        add_or_retry(case, spec)


def case_every_d(case):
    """Every D of the build, with rows and gradients across a 4 KB page."""
    rng, build = case.rng, case.build
    for dim in range(16, build.d_max + 1, 16):
        rows = 64
        base = fixed_table(case, dim, rows, page_offset=4096 - 4 * dim - 64)
        bags = [[1, 0, 1], [2, 1], [int(rng.integers(0, rows)), 1]]
        case.add_job({"dim": dim, "batch": 3, "mode": int(rng.integers(0, 3)), "bf16": bool(dim % 32),
                      "dy_page_offset": 4096 - 64, "tables": [{"rows": rows, "base": base, "bags": bags}],
                      "clear": True, "timing": {"lat": LAT_SHORT if dim % 48 else LAT_LONG}})


def case_stress(case):
    """Longer random jobs with the streams far apart, slow ports and late B responses."""
    rng, build = case.rng, case.build
    for number in range(4):
        dim = pick_dim(rng, build)
        batch = int(rng.integers(8, 25))
        rows = int(rng.integers(50, 5000))
        hot = [int(v) for v in rng.integers(0, rows, 12)]
        tables = [{"rows": rows, "bags": random_bags(rng, batch, rows, hot, 0.6, (0, 12))}]
        for _ in range(int(rng.integers(0, 3))):
            tables.append({"share": 0, "bags": random_bags(rng, batch, rows, hot, 0.6, (0, 12))})
        faults = [("dy_err", int(rng.integers(0, batch)), 1)] if rng.random() < 0.5 else []
        timing = [{"bag_gap": 0, "row_gap": 70, "lat": LAT_LONG},
                  {"bag_gap": 70, "row_gap": 0, "lat": LAT_MIXED, "b_hold_pct": 30},
                  {"rd_ready": 30, "ow_ready": 30, "lat": LAT_SHORT, "b_min": 20, "b_max": 120},
                  {"bag_gap": 0, "row_gap": 0, "rd_ready": 100, "ow_ready": 100, "lat": LAT_SHORT,
                   "b_min": 1, "b_max": 2, "end_ready": 100}][number]
        spec = {"dim": dim, "batch": batch, "mode": int(rng.integers(0, 3)), "bf16": bool(rng.random() < 0.5),
                "idx64": bool(rng.random() < 0.3), "tables": tables, "faults": faults, "clear": number == 0,
                "timing": timing}
        case.add_job(spec)


def case_read_stall(case):
    """Gradient reads and destination row reads that wait together on a stalled issuer."""
    rng, build = case.rng, case.build
    for number, dim in enumerate((16, 64, build.d_max)):
        batch = 24
        rows = 4000
        tables = [{"rows": rows, "bags": random_bags(rng, batch, rows, (), 0.0, (2, 6))}]
        case.add_job({"dim": dim, "batch": batch, "mode": fm.MODE_SUM, "bf16": bool(number % 2), "tables": tables,
                      "clear": True, "timing": {"bag_gap": 0, "row_gap": 0, "rd_ready": 10 + 10 * number,
                                                "lat": LAT_SHORT, "ow_ready": 100}})


def add_or_retry(case, spec):
    """Add a job, dropping its flips when the model leaves the outcome open."""
    state = (dict(case.mem.beats), dict(case.mem.rd_err), set(case.image), set(case.new_fail),
             case.engine.grad.inject, dict(case.engine.grad.counts), case.layout.next)
    try:
        case.add_job(spec)
    except fm.ModelUndefined as undefined:
        print(f"grad_case: {case.name}: {undefined}, job taken again without its flips")
        beats, rd_err, image, new_fail, inject, counts, layout_next = state
        case.mem.beats, case.mem.rd_err, case.image, case.new_fail = beats, rd_err, image, new_fail
        case.engine.grad.inject, case.engine.grad.counts, case.layout.next = inject, counts, layout_next
        case.add_job(dict(spec, injects=[]))


CASES = {"modes": case_modes, "repeat": case_repeat, "close_set": case_close_set, "close_words": case_close_words,
         "halves": case_halves, "errors": case_errors, "inject": case_inject,
         "inject_sum": case_inject_sum, "hold": case_hold,
         "empty": case_empty, "every_d": case_every_d, "stress": case_stress,
         "read_stall": case_read_stall, "random": case_random}


def main():
    parser = argparse.ArgumentParser(description="Write the cases of the gradient unit testbench.")
    parser.add_argument("--build", choices=sorted(BUILDS), default="default")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="folder for the case files")
    parser.add_argument("cases", nargs="*", default=list(CASES))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.cases:
        if name not in CASES:
            parser.error(f"unknown case {name}")
        seed = args.seed * 1000 + list(CASES).index(name)
        case = Case(name, args.build, seed)
        try:
            CASES[name](case)
        except CaseError as error:
            print(f"FAIL grad_case: {name}, {args.build} build, seed {seed}: {error}")
            return 1
        path = os.path.join(args.out, f"{name}.txt")
        case.write(path)
        print(f"grad_case: wrote {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
