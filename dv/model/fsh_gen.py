#!/usr/bin/env python3
# Feshie-EMB test case generator

import argparse
import contextlib
import json
import os
import shlex
import sys
import traceback

# Keep OpenBLAS to one thread. The generator does no matrix work, and the idle workers of a
# threaded OpenBLAS spin while the model is imported.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fsh_model as fm  # noqa: E402

RESP_CODES = {"slverr": fm.RESP_SLVERR, "decerr": fm.RESP_DECERR}
ERR_CODES = {name: code for code, name in fm.ERR_NAMES.items()}

DEFAULT_TIMING = {
    "rd_latency": [4, 40],
    "ar_stall": 10,
    "r_gap": 10,
    "interleave": 50,
    "aw_stall": 10,
    "w_stall": 10,
    "b_latency": [2, 20],
}

# Scenario checks the top-level testbench knows by name
CHECKS = ("registers", "doorbell_err", "stop_idle", "cycle", "cq_full", "ecc_zero", "proto_err",
          "table_prefetch", "stray_reset", "stamps", "stray_b")
MEASURES = ("gather", "overlap")


HOT_KINDS = {"pin": fm.KIND_PIN, "unpin": fm.KIND_UNPIN, "unpin_all": fm.KIND_UNPIN_ALL}
HOT_REGISTERS = ("lookups", "hits", "entries", "fill", "corrected", "uncorrected", "parity")
GRAD_REGISTERS = ("contrib", "merged", "rows", "groups", "corrected", "uncorrected", "hot_updated")
OUTCOME_NAMES = {0: "ok", None: "duplicate"}

# Counters that a write clears, by register offset. The stall and hold cycles depend on timing,
# so the model gives no total for them
CLEAR_COUNTERS = {
    "ECC_CORRECTED": 0x074, "ECC_UNCORRECTED": 0x078, "HOT_LOOKUPS": 0x090, "HOT_HITS": 0x094,
    "HOT_ECC_CORRECTED": 0x0A0, "HOT_ECC_UNCORR": 0x0A4, "HOT_TAG_PARITY": 0x0A8, "GRAD_CONTRIB": 0x0B0,
    "GRAD_MERGED": 0x0B4, "GRAD_ROWS": 0x0B8, "GRAD_GROUPS": 0x0BC, "GRAD_ECC_CORR": 0x0C0,
    "GRAD_ECC_UNCORR": 0x0C4, "GRAD_STALLS": 0x0C8, "GRAD_HOLDS": 0x0CC, "HOT_UPDATED": 0x0D4,
}


class CaseError(Exception):
    pass


def hot_inject_value(spec):
    """HOT_INJECT value with ARM set."""
    bits = [parse_int(b) for b in spec["bits"]]
    if not 1 <= len(bits) <= 2 or not all(0 <= b < 128 for b in bits):
        raise CaseError("a hot-row cache flip takes one or two bit positions from 0 to 127")
    target = fm.HOT_TARGET_NAMES[spec["target"]]
    value = bits[0] | (bits[-1] << 8) | fm.HOT_INJECT_ARM | (target << 18) | (parse_int(spec.get("word", 0)) << 20)
    if len(bits) == 2:
        value |= fm.HOT_INJECT_TWO
    return value


def grad_inject_value(spec):
    """GRAD_INJECT value with ARM set."""
    bits = [parse_int(b) for b in spec["bits"]]
    codeword = parse_int(spec.get("codeword", 0))
    if not 1 <= len(bits) <= 2 or not all(0 <= b < 128 for b in bits) or not 0 <= codeword < 32:
        raise CaseError("an accumulator flip takes one or two bit positions from 0 to 127 and a codeword from 0 to 31")
    value = bits[0] | (bits[-1] << 8) | fm.GRAD_INJECT_ARM | (codeword << 18)
    if len(bits) == 2:
        value |= fm.GRAD_INJECT_TWO
    return value


def parse_int(value):
    if isinstance(value, str):
        return int(value, 0)
    return int(value)


# Value generation

def random_f32(rng, count, kind):
    if kind == "int":
        return rng.integers(-4, 5, count).astype(np.float32)
    values = rng.standard_normal(count).astype(np.float32)
    if kind == "special":
        specials = np.array([0.0, -0.0, np.inf, -np.inf, np.nan, 1e-40, -3e-39, 1e-45, 3.0e38, -3.0e38,
                             65504.0, 6e-8, 1.0, -1.0], dtype=np.float32)
        pick = rng.random(count) < 0.08
        values[pick] = rng.choice(specials, pick.sum())
        odd_nan = rng.random(count) < 0.01
        values[odd_nan] = fm.bits_f32(np.full(odd_nan.sum(), 0xFFA00001, dtype=np.uint32))
    if kind == "edge":
        values = edge_f32(rng, values)
    return values


# Raw bit patterns for the edge value kind. NaNs, infinities and the largest finite values are
# kept rare, because one of them in a vector turns most pairs of that vector into NaN and hides
# the other edges
EDGE_F32 = np.array([0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000,
                     0x80800000, 0x3F800000, 0xBF800000], dtype=np.uint32)
EDGE_F32_NAN_INF = np.array([0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFA00001,
                             0x7FBFFFFF, 0x7F7FFFFF, 0xFF7FFFFF], dtype=np.uint32)
EDGE_F16 = np.array([0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x83FF, 0x0400, 0x3C00, 0xBC00], dtype=np.uint16)
EDGE_F16_NAN_INF = np.array([0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7C01, 0xFD55, 0x7BFF, 0xFBFF], dtype=np.uint16)
EDGE_BF16 = np.array([0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x807F, 0x0080, 0x3F80, 0xBF80], dtype=np.uint16)
EDGE_BF16_NAN_INF = np.array([0x7F80, 0xFF80, 0x7FC0, 0xFFC0, 0x7F81, 0xFFC1, 0x7F7F, 0xFF7F], dtype=np.uint16)
EDGE_RATE = 0.1
NAN_INF_RATE = 0.03
TINY_RATE = 0.25


def edge_bits(rng, bits, finite, nan_inf):
    """Replace some elements by edge patterns of their format, and now and then one by a NaN, an
    infinity or the largest finite value."""
    bits = bits.copy()
    pick = rng.random(bits.size) < EDGE_RATE
    bits[pick] = rng.choice(finite, pick.sum())
    if bits.size and rng.random() < NAN_INF_RATE:
        bits[rng.integers(0, bits.size)] = rng.choice(nan_inf)
    return bits


def edge_scale(rng, kind):
    """Factor that puts a whole table or dense matrix so low that its products are subnormal."""
    if kind == "edge" and rng.random() < TINY_RATE:
        return np.float32(2.0) ** np.float32(-int(rng.integers(60, 72)))
    return np.float32(1.0)


def edge_f32(rng, values):
    """Scale some values towards the ends of the range and replace others by edge patterns."""
    values = values.astype(np.float32)
    scale = rng.random(values.size) < 0.05
    values[scale] *= np.float32(2.0) ** rng.integers(-140, 50, scale.sum()).astype(np.float32)
    return fm.bits_f32(edge_bits(rng, fm.f32_bits(values), EDGE_F32, EDGE_F32_NAN_INF))


# FP8 codes of the OCP 8-bit floating point encodings
E4M3 = fm.FMT_FP8_E4M3
E5M2 = fm.FMT_FP8_E5M2
FP8_FORMATS = (E4M3, E5M2)
FP8_NAN = {E4M3: (0x7F, 0xFF), E5M2: (0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF)}
FP8_INF = {E4M3: (), E5M2: (0x7C, 0xFC)}
FP8_MAX = {E4M3: (0x7E, 0xFE), E5M2: (0x7B, 0xFB)}
FP8_SUBNORMAL = {E4M3: tuple(range(0x01, 0x08)) + tuple(range(0x81, 0x88)),
                 E5M2: (0x01, 0x02, 0x03, 0x81, 0x82, 0x83)}
FP8_NEG_ZERO = 0x80

# Codes of 0 to 4, negated by the sign bit
FP8_INT = {E4M3: (0x00, 0x38, 0x40, 0x44, 0x48), E5M2: (0x00, 0x3C, 0x40, 0x42, 0x44)}

# Zeros, the smallest and largest subnormals, the smallest normals and one
EDGE_FP8 = {E4M3: (0x00, 0x80, 0x01, 0x81, 0x07, 0x87, 0x08, 0x88, 0x38, 0xB8),
            E5M2: (0x00, 0x80, 0x01, 0x81, 0x03, 0x83, 0x04, 0x84, 0x3C, 0xBC)}
EDGE_FP8_NAN_INF = {fmt: FP8_NAN[fmt] + FP8_INF[fmt] + FP8_MAX[fmt] for fmt in FP8_FORMATS}

# Kinds that put one special element into every even row, and kinds that fill whole rows
FP8_SPARSE_KINDS = ("nan", "inf")
FP8_ROW_KINDS = ("max", "subnormal", "negzero", "positive")


def fp8_finite(fmt):
    return np.array([c for c in range(256) if c not in FP8_NAN[fmt] + FP8_INF[fmt]], dtype=np.uint8)


def fp8_kind_codes(fmt, kind):
    codes = {
        "nan": FP8_NAN[fmt],
        "inf": FP8_INF[fmt],
        "max": FP8_MAX[fmt],
        "subnormal": FP8_SUBNORMAL[fmt],
        "negzero": (FP8_NEG_ZERO,),
        "positive": tuple(int(c) for c in fp8_finite(fmt) if 0 < c < 0x80),
    }[kind]
    if not codes:
        raise CaseError(f"format {fmt} has no {kind} codes")
    return np.array(codes, dtype=np.uint8)


def encode_fp8_rows(rng, fmt, dim, rows, kind):
    """FP8 rows of D codes, pitch D. Rows of the "codes" and "special" kinds draw all 256 codes.
    The other kinds keep to finite codes, apart from a NaN or infinity now and then in an edge
    row and the special elements of the kinds for directed cases."""
    finite = fp8_finite(fmt)
    out = np.empty((rows, dim), dtype=np.uint8)
    for r in range(rows):
        if kind in ("codes", "special"):
            row = rng.integers(0, 256, dim, dtype=np.uint8)
        elif kind == "int":
            magnitude = np.array(FP8_INT[fmt], dtype=np.uint8)[rng.integers(0, 5, dim)]
            row = magnitude | (rng.integers(0, 2, dim, dtype=np.uint8) << 7)
        elif kind in FP8_ROW_KINDS:
            row = rng.choice(fp8_kind_codes(fmt, kind), dim)
        elif kind in ("normal", "finite", "edge") + FP8_SPARSE_KINDS:
            row = rng.choice(finite, dim)
            if kind == "edge":
                row = edge_bits(rng, row, EDGE_FP8[fmt], EDGE_FP8_NAN_INF[fmt])
            if kind in FP8_SPARSE_KINDS and r % 2 == 0:
                row[rng.integers(0, dim)] = rng.choice(fp8_kind_codes(fmt, kind))
        else:
            raise CaseError(f"unknown value kind {kind} for an FP8 table")
        out[r] = row
    return out.tobytes()


def encode_rows(rng, fmt, dim, rows, kind):
    """Random table contents as bytes, one row per pitch."""
    if fmt in FP8_FORMATS:
        return encode_fp8_rows(rng, fmt, dim, rows, kind)
    if kind in FP8_SPARSE_KINDS + FP8_ROW_KINDS + ("codes", "finite"):
        raise CaseError(f"value kind {kind} is for FP8 tables only")
    pitch = fm.row_pitch(fmt, dim)
    out = bytearray(rng.integers(0, 256, rows * pitch, dtype=np.uint8).tobytes())
    tiny = edge_scale(rng, kind) if fmt != fm.FMT_FP16 else np.float32(1.0)
    for r in range(rows):
        base = r * pitch
        if fmt == fm.FMT_FP32:
            data = (random_f32(rng, dim, kind) * tiny).astype("<f4").tobytes()
        elif fmt == fm.FMT_FP16:
            data = random_f32(rng, dim, kind).astype("<f2")
            if kind == "edge":
                data = edge_bits(rng, data.view("<u2"), EDGE_F16, EDGE_F16_NAN_INF)
            data = data.tobytes()
        elif fmt == fm.FMT_BF16:
            data = fm.f32_to_bf16_bits(random_f32(rng, dim, kind) * tiny).astype("<u2")
            if kind == "edge":
                data = edge_bits(rng, data, EDGE_BF16, EDGE_BF16_NAN_INF)
            data = data.tobytes()
            if kind == "special":
                raw = np.frombuffer(data, dtype="<u2").copy()
                raw[rng.random(dim) < 0.02] = 0xFFC1
                data = raw.tobytes()
        else:
            top = 256 if fmt == fm.FMT_INT8 else 16
            quant = rng.integers(0, top, dim).astype(np.uint8)
            if kind == "int":
                scale, bias = np.float32(0.5), np.float32(-1.0)
            else:
                scale = np.float32(rng.standard_normal() * (0.02 if top == 256 else 0.3))
                bias = np.float32(rng.standard_normal())
            if kind == "edge" and rng.random() < 0.25:
                scale, bias = edge_f32(rng, np.array([scale, bias], dtype=np.float32))
            if fmt == fm.FMT_INT4:
                quant = (quant[0::2] | (quant[1::2] << 4)).astype(np.uint8)
            data = quant.tobytes() + (np.array([scale, bias], dtype=np.float32) * tiny).astype("<f4").tobytes()
        out[base:base + len(data)] = data
    return bytes(out)


# Memory layout

PAGE_BYTES = 4096


class Layout:
    def __init__(self, rng, base):
        self.rng = rng
        self.next = base

    def alloc(self, size, spread=True):
        gap = int(self.rng.integers(0, 40)) * fm.BEAT_BYTES if spread else 0
        addr = fm.round_up(self.next + gap, fm.BEAT_BYTES)
        self.next = addr + max(size, 1)
        return addr

    def alloc_page_offset(self, size, offset):
        """The next free address at the given offset within a 4 KB page."""
        if offset % fm.BEAT_BYTES or not 0 <= offset < PAGE_BYTES:
            raise CaseError(f"page offset 0x{offset:x} is not a 64-byte aligned offset within 4 KB")
        addr = fm.round_up(self.next, PAGE_BYTES) + offset
        if addr - PAGE_BYTES >= self.next:
            addr -= PAGE_BYTES
        self.next = addr + max(size, 1)
        return addr

    def alloc_page_end(self, size):
        """An area that ends exactly at a 4 KB boundary. The page above it is left free, so
        that a case can make it answer with an error."""
        if size % fm.BEAT_BYTES:
            raise CaseError(f"an area of {size} bytes cannot both start 64-byte aligned and end at 4 KB")
        end = fm.round_up(self.next + size, PAGE_BYTES)
        self.next = end + PAGE_BYTES
        return end - size


def expand_jobs(specs):
    """Copies of a job with "repeat", each with its own tag."""
    out = []
    for spec in specs:
        count = parse_int(spec.get("repeat", 1))
        for k in range(count):
            job = {key: value for key, value in spec.items() if key != "repeat"}
            if count > 1:
                job["tag"] = parse_int(spec.get("tag", 0x1000 + len(out))) + k
            out.append(job)
    return out


def expand_tables(specs):
    """Features with "repeat" read the rows of their first table through bags of their own."""
    out = []
    for spec in specs:
        count = parse_int(spec.get("repeat", 1))
        first = {key: value for key, value in spec.items() if key != "repeat"}
        out.append(first)
        if count > 1 and "same_as" not in first:
            share = {"same_as": len(out)}
        else:
            share = {"same_as": first["same_as"]} if "same_as" in first else {}
        for _ in range(count - 1):
            copy = {key: first[key] for key in ("format", "bag_len", "bag_lengths", "bags", "values", "pinned_rows",
                                                "pinned_share") if key in first}
            copy.update(share)
            out.append(copy)
    return out


def beats_of(addr, size):
    first = addr & ~(fm.BEAT_BYTES - 1)
    return list(range(first, addr + max(size, 1), fm.BEAT_BYTES))


class CaseBuilder:
    def __init__(self, case, build, seed):
        self.case = case
        self.build = build
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.mem = fm.Memory()
        self.layout = Layout(self.rng, parse_int(case.get("base", 0x3_4000_0000)) + int(self.rng.integers(0, 64)) * 64)
        self.jobs = []
        self.desc_images = []
        self.pending_write_errors = []
        self.rd_delay = self.mem.rd_delay
        self.b_holds = []
        self.flips = {}
        self.hot_injects = {}
        self.grad_injects = {}
        self.patches = {}
        self.patch_lines = []
        self.current = None

    def put(self, addr, data):
        self.mem.map_region(addr, len(data), self.rng)
        self.mem.write(addr, data)

    def fill_reserved(self, data, spans):
        """Random bytes in reserved fields, which the engine ignores."""
        data = bytearray(data)
        for low, high in spans:
            data[low:high] = self.rng.integers(0, 256, high - low, dtype=np.uint8).tobytes()
        return bytes(data)

    def descriptor_image(self, desc):
        """Descriptor bytes with random reserved bytes. The kind byte sits in the old reserved
        span, so the span is drawn whole and the kind written over it to keep the draws of
        earlier cases."""
        image = bytearray(self.fill_reserved(fm.pack_descriptor(desc), fm.DESC_RESERVED))
        image[fm.DESC_KIND] = desc.kind
        return bytes(image)

    def slot_shared(self, number):
        """True when another job of the case takes the same ring slot."""
        return number >= self.ring_size or number + self.ring_size < len(self.job_specs)

    def build_case(self):
        self.job_specs = [job for job in expand_jobs(self.case["jobs"])
                          if self.build_name in job.get("builds", [self.build_name])]
        if not self.job_specs:
            raise CaseError(f"no job of the case runs on the {self.build_name} build")
        ring_size = parse_int(self.case.get("ring_size", len(self.job_specs) + 1))
        if ring_size < 2:
            raise CaseError("ring_size must be at least 2")
        self.ring_base = self.layout.alloc(ring_size * fm.DESC_BYTES)
        self.ring_size = ring_size
        self.mem.map_region(self.ring_base, ring_size * fm.DESC_BYTES, self.rng)
        for k, job in enumerate(self.job_specs):
            kind = job.get("kind", "gather")
            if kind == "gather":
                self.jobs.append(self.build_job(k, job))
            elif kind == "backward":
                self.jobs.append(self.build_backward_job(k, job))
            else:
                self.jobs.append(self.hot_stub(k, job))

        # Pin and unpin lists name rows of any gather job, so they are laid out last
        for k, job in enumerate(self.job_specs):
            if self.jobs[k]["kind"] not in (fm.KIND_GATHER, fm.KIND_BACKWARD):
                self.build_hot_job(self.jobs[k], job)
            if "hot_inject" in job:
                self.hot_injects[k] = hot_inject_value(job["hot_inject"])
            if "grad_inject" in job:
                self.grad_injects[k] = grad_inject_value(job["grad_inject"])
            if "patch" in job:
                self.patches[k] = [self.patch_row(self.jobs[k], item) for item in job["patch"]]
        for k, job in enumerate(self.job_specs):
            self.inject_errors(self.jobs[k], job.get("errors", []))
            self.add_delays(self.jobs[k], job.get("delays", []))
            if "ecc" in job:
                self.add_flip(k, self.jobs[k], job["ecc"])
            hold = job.get("b_hold")
            if hold is not None:
                if k + 1 >= len(self.job_specs):
                    raise CaseError("b_hold needs a job after the held one")
                self.b_holds.append((k, k + 1, parse_int(hold["cycles"])))

    def build_job(self, number, spec):
        rng = self.rng
        kind = spec.get("values", self.case.get("values", "normal"))
        batch = parse_int(spec.get("batch", 1))
        dim = parse_int(spec.get("dim", 16))
        mode = fm.MODE_NAMES[spec.get("mode", "sum")]
        idx64 = bool(spec.get("idx64", False))
        width = 8 if idx64 else 4
        flags = mode
        flags |= fm.FLAG_IDX64 if idx64 else 0
        flags |= fm.FLAG_OUT_BF16 if spec.get("out_bf16", False) else 0
        flags |= fm.FLAG_DENSE_FIRST if spec.get("dense_first", False) else 0
        flags |= fm.FLAG_DENSE_BF16 if spec.get("dense_bf16", False) else 0
        flags |= fm.FLAG_HOT if spec.get("hot", False) else 0
        info = {"number": number, "kind": fm.KIND_GATHER, "width": width, "tables": [], "batch": batch}
        self.current = info

        # Dense matrix
        dense_size = 2 if flags & fm.FLAG_DENSE_BF16 else 4
        dense_kind = spec.get("dense_values", kind)
        dense = random_f32(rng, batch * dim, dense_kind) * edge_scale(rng, dense_kind)
        if dense_size == 2:
            dense_bytes = fm.f32_to_bf16_bits(dense).astype("<u2").tobytes()
        else:
            dense_bytes = dense.astype("<f4").tobytes()
        dense_addr = self.layout.alloc(len(dense_bytes))
        self.put(dense_addr, dense_bytes)
        info["dense_addr"] = dense_addr
        info["dense_size"] = dense_size
        info["dim"] = dim

        # Tables with their lists
        entries = []
        for t, tspec in enumerate(expand_tables(spec["tables"])):
            entries.append(self.build_table(tspec, info, batch, dim, mode, width, kind))

        table_addr = self.layout.alloc(len(entries) * fm.TABLE_ENTRY_BYTES)
        self.put(table_addr, b"".join(self.fill_reserved(fm.pack_table_entry(e), fm.TABLE_RESERVED)
                                      for e in entries))
        info["table_addr"] = table_addr

        # Output area, written only
        features = len(entries) + 1
        pitch = fm.output_pitch(features, dim, bool(flags & fm.FLAG_DENSE_FIRST), bool(flags & fm.FLAG_OUT_BF16))
        out_addr = self.layout.alloc(batch * pitch)
        info["out_addr"] = out_addr

        # Descriptor, with raw overrides for invalid-descriptor cases
        desc = fm.Descriptor(tag=parse_int(spec.get("tag", 0x1000 + number)), batch=batch, tables=len(entries),
                             flags=flags, dim=dim, dense_addr=dense_addr, out_addr=out_addr, table_addr=table_addr)
        for name, value in spec.get("desc", {}).items():
            setattr(desc, name, parse_int(value))
        desc_addr = self.ring_base + (number % self.ring_size) * fm.DESC_BYTES
        image = self.descriptor_image(desc)
        self.mem.write(desc_addr, image)
        self.desc_images.append(image)
        info["desc_addr"] = desc_addr
        return info

    def build_table(self, tspec, info, batch, dim, mode, width, kind):
        rng = self.rng
        fmt = fm.FORMAT_NAMES[tspec.get("format", "fp32")]
        tinfo = {"format": fmt}
        same = tspec.get("same_as")
        if same is not None or "rows_of" in tspec:
            if same is not None:
                other = info["tables"][same - 1]
            else:
                other = self.table_ref(tspec["rows_of"]["job"], tspec["rows_of"]["table"])
                if other["dim"] != dim:
                    raise CaseError("a table that reads the rows of another job's table needs its D")
            base, rows, fmt = other["base"], other["rows"], other["format"]
            tinfo["format"] = fmt
        else:
            rows = parse_int(tspec.get("rows", 64))
            size = rows * fm.row_pitch(fmt, dim)

            # Place the rows, then fill them
            if "base" in tspec:
                base = parse_int(tspec["base"])
                if any(beat in self.mem.beats for beat in beats_of(base, size)):
                    raise CaseError(f"the table at 0x{base:x} overlaps memory already in use")
            elif "page_offset" in tspec:
                base = self.layout.alloc_page_offset(size, parse_int(tspec["page_offset"]))
            elif tspec.get("ends_at_page", False):
                base = self.layout.alloc_page_end(size)
            else:
                base = self.layout.alloc(size)
            data = bytearray(encode_rows(rng, fmt, dim, rows, tspec.get("values", kind)))
            self.set_codes(data, tspec.get("set", []), fmt, dim, rows)
            self.put(base, data)
        tinfo["base"] = base
        tinfo["rows"] = rows
        tinfo["pitch"] = fm.row_pitch(fmt, dim)
        tinfo["size"] = fm.row_bytes(fmt, dim)
        tinfo["dim"] = dim

        # Bags as index lists, or raw lists that need not form bags
        raw_lists = "indices" in tspec and "offsets" in tspec
        if "bags" in tspec:
            self.current_table = (len(info["tables"]) + 1, tinfo)
            bags = [[self.resolve_row(info["number"], len(info["tables"]) + 1, i) for i in bag]
                    for bag in tspec["bags"]]
        elif raw_lists:
            bags = [[] for _ in range(batch)]
        else:
            if "bag_lengths" in tspec:
                lengths = [parse_int(n) for n in tspec["bag_lengths"]]
            else:
                low, high = tspec.get("bag_len", [0, 8])
                lengths = [int(rng.integers(low, high + 1)) for _ in range(batch)]
            if "pinned_rows" in tspec:
                bags = [self.pinned_bag(tspec, rows, n) for n in lengths]
            else:
                bags = [list(rng.integers(0, max(rows, 1), n)) for n in lengths]
        if len(bags) != batch:
            raise CaseError("a table needs one bag per sample")
        indices = [i for bag in bags for i in bag]
        if "indices" in tspec:
            indices = [parse_int(i) for i in tspec["indices"]]
        offsets = [0]
        for bag in bags:
            offsets.append(offsets[-1] + len(bag))
        if "offsets" in tspec:
            offsets = [parse_int(o) for o in tspec["offsets"]]
        tinfo["indices"] = [int(i) for i in indices]
        tinfo["offsets"] = offsets

        # Lists in memory
        mask = (1 << (8 * width)) - 1
        offset_bytes = b"".join((o & mask).to_bytes(width, "little") for o in offsets)
        offset_addr = self.layout.alloc(len(offset_bytes))
        self.put(offset_addr, offset_bytes)
        index_bytes = b"".join((int(i) & mask).to_bytes(width, "little") for i in indices)
        index_addr = self.layout.alloc(len(index_bytes))
        if index_bytes:
            self.put(index_addr, index_bytes)
        weight_addr = 0
        if mode == fm.MODE_WSUM or "weights" in tspec:
            if "weights" in tspec:
                weights = np.array([float(w) for w in tspec["weights"]], dtype=np.float32)
            else:
                weights = random_f32(rng, len(indices), tspec.get("weight_values", kind))
            weight_bytes = weights.astype("<f4").tobytes()
            weight_addr = self.layout.alloc(len(weight_bytes))
            if weight_bytes:
                self.put(weight_addr, weight_bytes)
        tinfo.update(offset_addr=offset_addr, index_addr=index_addr, weight_addr=weight_addr)
        info["tables"].append(tinfo)

        entry = fm.TableEntry(base=base, rows=rows, fmt=fmt, dim=dim, index_addr=index_addr,
                              offset_addr=offset_addr, weight_addr=weight_addr)
        for name, value in tspec.get("entry", {}).items():
            setattr(entry, "fmt" if name == "format" else name, parse_int(value))
        return entry

    def build_backward_job(self, number, spec):
        rng = self.rng
        kind = spec.get("values", self.case.get("values", "normal"))
        batch = parse_int(spec.get("batch", 1))
        dim = parse_int(spec.get("dim", 16))
        mode = fm.MODE_NAMES[spec.get("mode", "sum")]
        idx64 = bool(spec.get("idx64", False))
        dy_bf16 = bool(spec.get("dy_bf16", False))
        width = 8 if idx64 else 4
        flags = mode | (fm.FLAG_IDX64 if idx64 else 0) | (fm.FLAG_DENSE_BF16 if dy_bf16 else 0)

        # Flags that a backward job ignores are drawn at random
        ignored = int(rng.integers(0, 8))
        flags |= (fm.FLAG_OUT_BF16 if ignored & 1 else 0) | (fm.FLAG_DENSE_FIRST if ignored & 2 else 0) \
            | (fm.FLAG_HOT if ignored & 4 else 0)
        info = {"number": number, "kind": fm.KIND_BACKWARD, "width": width, "tables": [], "batch": batch,
                "dim": dim, "dy_bf16": dy_bf16}
        self.current = info

        # Destination tables with their lists, FP32 unless a case overrides the entry
        entries = []
        for tspec in expand_tables(spec["tables"]):
            tspec = dict(tspec)
            tspec.setdefault("format", "fp32")
            entries.append(self.build_table(tspec, info, batch, dim, mode, width, kind))
        tables = len(entries)

        # Gradients, one vector of D elements a pitch for every sample and table
        pitch = fm.dy_pitch(dim, dy_bf16)
        dy_kind = spec.get("dy_values", kind)
        image = bytearray(rng.integers(0, 256, batch * tables * pitch, dtype=np.uint8).tobytes())
        scale = edge_scale(rng, dy_kind)
        for k in range(batch * tables):
            values = random_f32(rng, dim, dy_kind) * scale
            if dy_bf16:
                data = fm.f32_to_bf16_bits(values).astype("<u2")
                if dy_kind == "edge":
                    data = edge_bits(rng, data, EDGE_BF16, EDGE_BF16_NAN_INF)
                data = data.tobytes()
            else:
                data = values.astype("<f4").tobytes()
            image[k * pitch:k * pitch + len(data)] = data
        if "dy_page_offset" in spec:
            dy_addr = self.layout.alloc_page_offset(len(image), parse_int(spec["dy_page_offset"]))
        else:
            dy_addr = self.layout.alloc(len(image))
        self.put(dy_addr, bytes(image))
        info["dense_addr"] = dy_addr
        info["dy_pitch"] = pitch

        table_addr = self.layout.alloc(tables * fm.TABLE_ENTRY_BYTES)
        self.put(table_addr, b"".join(self.fill_reserved(fm.pack_table_entry(e), fm.TABLE_RESERVED)
                                      for e in entries))
        info["table_addr"] = table_addr

        # The output address is ignored, so it holds any value
        desc = fm.Descriptor(tag=parse_int(spec.get("tag", 0x1000 + number)), batch=batch, tables=tables, flags=flags,
                             dim=dim, dense_addr=dy_addr, out_addr=int(rng.integers(0, 1 << 63)), table_addr=table_addr,
                             kind=fm.KIND_BACKWARD)
        for name, value in spec.get("desc", {}).items():
            setattr(desc, name, parse_int(value))
        desc_addr = self.ring_base + (number % self.ring_size) * fm.DESC_BYTES
        image = self.descriptor_image(desc)
        self.mem.write(desc_addr, image)
        self.desc_images.append(image)
        info["desc_addr"] = desc_addr
        return info

    def pinned_bag(self, tspec, rows, length):
        """A bag whose given share of lookups falls in the first rows of the table, the ones a
        pin job names, and the rest in the rows after them, in random order."""
        pinned = parse_int(tspec["pinned_rows"])
        if not 0 < pinned < rows:
            raise CaseError(f"pinned_rows {pinned} must leave rows of a table of {rows} on both sides")
        hits = int(round(float(tspec.get("pinned_share", 1.0)) * length))
        bag = np.concatenate([self.rng.integers(0, pinned, hits), self.rng.integers(pinned, rows, length - hits)])
        return [int(i) for i in self.rng.permutation(bag)]

    def set_codes(self, data, items, fmt, dim, rows):
        """Place given FP8 codes at given rows and lanes."""
        if items and fmt not in FP8_FORMATS:
            raise CaseError("codes can be set in FP8 tables only")
        for item in items:
            row = parse_int(item["row"])
            lanes = item["lanes"] if "lanes" in item else [item["lane"]]
            lanes = range(dim) if lanes == "all" else [parse_int(k) for k in lanes]
            if not 0 <= row < rows or not all(0 <= k < dim for k in lanes):
                raise CaseError(f"row {row} lanes {list(lanes)} outside a table of {rows} rows of {dim}")
            for lane in lanes:
                data[row * dim + lane] = parse_int(item["code"])

    # Pin and unpin jobs

    def hot_stub(self, number, spec):
        kind = HOT_KINDS.get(spec["kind"])
        if kind is None:
            raise CaseError(f"unknown job kind {spec['kind']}")
        self.desc_images.append(None)
        return {"number": number, "kind": kind, "tables": [], "batch": 0,
                "desc_addr": self.ring_base + (number % self.ring_size) * fm.DESC_BYTES}

    def table_ref(self, job, table):
        job = parse_int(job)
        if self.current is not None and job == self.current["number"]:
            info = self.current
        elif 0 <= job < len(self.jobs):
            info = self.jobs[job]
        else:
            raise CaseError(f"job {job} is not laid out before the row that names it")
        table = parse_int(table)
        if info["kind"] not in (fm.KIND_GATHER, fm.KIND_BACKWARD):
            raise CaseError(f"job {job} is a {fm.KIND_NAMES[info['kind']]} job and has no tables")
        if info is self.current and table == len(info["tables"]) + 1 and getattr(self, "current_table", None):
            return self.current_table[1]
        if not 1 <= table <= len(info["tables"]):
            raise CaseError(f"job {job} has no table {table}")
        return info["tables"][table - 1]

    def resolve_row(self, job, table, row):
        """A row index, given as a number or as the n-th other row of a table that falls in the
        cache set of a named row."""
        if not isinstance(row, dict):
            return parse_int(row)
        if "same_grad_set_as" in row:
            ref = row["same_grad_set_as"]

            def set_of(addr):
                return fm.grad_set(addr, self.build.grad_sets)
        else:
            ref = row["same_set_as"]

            def set_of(addr):
                return fm.hot_set(addr, self.build.hot_sets)
        ref_table = self.table_ref(ref["job"], ref["table"])
        ref_addr = ref_table["base"] + self.resolve_row(ref["job"], ref["table"], ref["row"]) * ref_table["pitch"]
        target = set_of(ref_addr)
        tinfo = self.table_ref(job, table)
        skip = parse_int(row.get("skip", 0))
        for index in range(parse_int(row.get("from", 0)), tinfo["rows"]):
            addr = tinfo["base"] + index * tinfo["pitch"]
            if addr != ref_addr and set_of(addr) == target:
                if skip == 0:
                    return index
                skip -= 1
        if "fallback" in row:
            return parse_int(row["fallback"])
        raise CaseError(f"table {table} of job {job} has too few rows in the set of row 0x{ref_addr:x}")

    def resolve_entry(self, item):
        """(address, format, D) of a list entry, from a table row or given raw."""
        if "addr" in item:
            addr = parse_int(item["addr"])
            fmt = item["format"]
            fmt = fm.FORMAT_NAMES[fmt] if isinstance(fmt, str) else parse_int(fmt)
            dim = parse_int(item["dim"])
            if fm.hot_entry_valid(addr, fmt, dim, self.build):
                self.mem.map_region(addr, fm.row_bytes(fmt, dim), self.rng)
        else:
            tinfo = self.table_ref(item["job"], item["table"])
            addr = tinfo["base"] + self.resolve_row(item["job"], item["table"], item["row"]) * tinfo["pitch"]
            fmt, dim = tinfo["format"], tinfo["dim"]
        addr += parse_int(item.get("addr_offset", 0))
        if "set_format" in item:
            value = item["set_format"]
            fmt = fm.FORMAT_NAMES[value] if isinstance(value, str) else parse_int(value)
        dim = parse_int(item.get("set_dim", dim))
        return addr, fmt, dim

    def build_hot_job(self, info, spec):
        rng = self.rng
        self.current = None
        kind = info["kind"]
        items = []
        for item in spec.get("entries", []):
            if "rows" in item:
                rows = item["rows"]
                if isinstance(rows, dict):
                    first = parse_int(rows.get("first", 0))
                    rows = range(first, first + parse_int(rows["count"]))
                items += [{**{key: value for key, value in item.items() if key != "rows"}, "row": row}
                          for row in rows]
            else:
                items.append(item)
        entries = [self.resolve_entry(item) for item in items]
        batch = parse_int(spec.get("batch", len(entries)))
        info["entries"] = entries
        info["batch"] = batch

        # List of 16-byte entries, reserved bytes random
        list_addr = 0x40 * int(rng.integers(0, 1 << 20))
        if kind != fm.KIND_UNPIN_ALL:
            data = bytearray()
            for addr, fmt, dim in entries:
                item = bytearray(rng.integers(0, 256, fm.HOT_LIST_ENTRY_BYTES, dtype=np.uint8).tobytes())
                item[0:8] = addr.to_bytes(8, "little")
                item[8] = fmt & 0xFF
                item[10:12] = dim.to_bytes(2, "little")
                data += item
            if "list_page_offset" in spec:
                list_addr = self.layout.alloc_page_offset(len(data), parse_int(spec["list_page_offset"]))
            else:
                list_addr = self.layout.alloc(len(data))
            if data:
                self.put(list_addr, bytes(data))
        info["list_addr"] = list_addr

        # The fields a pin or unpin job ignores hold random values
        desc = fm.Descriptor(tag=parse_int(spec.get("tag", 0x1000 + info["number"])), batch=batch,
                             tables=int(rng.integers(0, 256)), flags=int(rng.integers(0, 256)),
                             dim=int(rng.integers(0, 1 << 16)), dense_addr=int(rng.integers(0, 1 << 62)),
                             out_addr=int(rng.integers(0, 1 << 62)), table_addr=list_addr, kind=kind)
        for name, value in spec.get("desc", {}).items():
            setattr(desc, name, parse_int(value))
        image = self.descriptor_image(desc)
        self.mem.write(info["desc_addr"], image)
        self.desc_images[info["number"]] = image
        info["table_addr"] = desc.table_addr

        # Read errors and delays on list beats and on the row reads of entries
        for item in spec.get("list_errors", []):
            addr = list_addr + parse_int(item["entry"]) * fm.HOT_LIST_ENTRY_BYTES
            self.mem.rd_err[addr & ~(fm.BEAT_BYTES - 1)] = RESP_CODES[item.get("resp", "slverr").lower()]
        for item in spec.get("row_errors", []):
            first, _ = fm.row_span(*entries[parse_int(item["entry"])])
            self.mem.rd_err[first + parse_int(item.get("beat", 0)) * fm.BEAT_BYTES] = \
                RESP_CODES[item.get("resp", "slverr").lower()]
        for item in spec.get("row_delays", []):
            first, beats = fm.row_span(*entries[parse_int(item["entry"])])
            chosen = [parse_int(item["beat"])] if "beat" in item else range(beats)
            for beat in chosen:
                addr = first + beat * fm.BEAT_BYTES
                self.rd_delay[addr] = max(parse_int(item["cycles"]), self.rd_delay.get(addr, 0))

    def patch_row(self, info, item):
        """New random contents for a row, written into memory once the job has completed."""
        if "entry" in item:
            addr, fmt, dim = info["entries"][parse_int(item["entry"])]
        else:
            addr, fmt, dim = self.resolve_entry(item)
        data = encode_rows(self.rng, fmt, dim, 1, item.get("values", "normal"))[:fm.row_bytes(fmt, dim)]
        return addr, data

    def bag_indices(self, table, sample):
        low, high = table["offsets"][sample], table["offsets"][sample + 1]
        if not 0 <= low <= high <= len(table["indices"]):
            raise CaseError(f"sample {sample} has no well-formed bag to pick a row from")
        return table["indices"][low:high]

    def row_of(self, table, item):
        """Row index named directly or by its sample and bag position."""
        if "row" in item:
            return parse_int(item["row"])
        bag = self.bag_indices(table, parse_int(item["sample"]))
        pos = item.get("pos", 0)
        if pos == "last":
            pos = len(bag) - 1
        if not 0 <= parse_int(pos) < len(bag):
            raise CaseError(f"bag position {pos} outside a bag of {len(bag)} rows")
        return bag[parse_int(pos)]

    def target_beats(self, info, item):
        """Beat addresses an error or a delay applies to."""
        kind = item["kind"]
        beat = item.get("beat")
        table = info["tables"][parse_int(item["table"]) - 1] if "table" in item else None
        if kind == "desc":
            if self.slot_shared(info["number"]):
                raise CaseError(f"the descriptor slot of job {info['number']} is reused when the ring wraps")
            return [info["desc_addr"]]
        if kind == "table_array":
            return beats_of(info["table_addr"] + (parse_int(item["table"]) - 1) * fm.TABLE_ENTRY_BYTES, 1)
        if kind == "offset":
            return beats_of(table["offset_addr"] + parse_int(item["entry"]) * info["width"], 1)
        if kind == "index":
            return beats_of(table["index_addr"] + parse_int(item["pos"]) * info["width"], 1)
        if kind == "weight":
            return beats_of(table["weight_addr"] + parse_int(item["pos"]) * 4, 1)
        if kind == "row":
            start = table["base"] + self.row_of(table, item) * table["pitch"]
            if beat is not None:
                return [(start & ~(fm.BEAT_BYTES - 1)) + parse_int(beat) * fm.BEAT_BYTES]
            return beats_of(start, table["size"])
        if kind == "bag":
            out = []
            for index in self.bag_indices(table, parse_int(item["sample"])):
                out += beats_of(table["base"] + index * table["pitch"], table["size"])
            return out
        if kind == "dy":
            if info["kind"] != fm.KIND_BACKWARD:
                raise CaseError("a dY target needs a backward job")
            start = info["dense_addr"] + (parse_int(item["sample"]) * len(info["tables"]) + parse_int(item["table"]) - 1) \
                * info["dy_pitch"]
            if beat is not None:
                return [start + parse_int(beat) * fm.BEAT_BYTES]
            return beats_of(start, info["dy_pitch"])
        if kind == "dense":
            start = info["dense_addr"] + parse_int(item["sample"]) * info["dim"] * info["dense_size"]
            if beat is not None:
                return beats_of(start + parse_int(beat) * fm.BEAT_BYTES, 1)
            return beats_of(start, info["dim"] * info["dense_size"])
        raise CaseError(f"unknown target kind {kind}")

    def inject_errors(self, info, errors):
        for err in errors:
            resp = RESP_CODES[err.get("resp", "slverr").lower()]
            if err["kind"] == "write":
                self.pending_write_errors.append((info, parse_int(err["sample"]), parse_int(err.get("beat", 0)), resp))
                continue
            if err["kind"] == "row_write":
                # A failing write response on every write of one destination beat
                addr = self.target_beats(info, {**err, "kind": "row"})[0]
                self.mem.wr_err[addr] = resp
                continue
            if err["kind"] == "past_table":
                self.error_past_table(info, err, resp)
                continue

            # A read error names one beat, the first of its target unless a beat is given
            addr = self.target_beats(info, err)[0]
            self.mem.rd_err[addr] = resp

    def error_past_table(self, info, err, resp):
        """Error responses on the beats after the last row of a table, which no row read may touch."""
        table = info["tables"][parse_int(err["table"]) - 1]
        first = fm.round_up(table["base"] + table["rows"] * table["pitch"], fm.BEAT_BYTES)
        for k in range(parse_int(err.get("beats", PAGE_BYTES // fm.BEAT_BYTES))):
            addr = first + k * fm.BEAT_BYTES
            if addr in self.mem.beats:
                raise CaseError(f"the beat at 0x{addr:x} past table {err['table']} holds other data")
            self.mem.rd_err[addr] = resp

    def add_delays(self, info, delays):
        for item in delays:
            cycles = parse_int(item["cycles"])
            for addr in self.target_beats(info, item):
                self.rd_delay[addr] = max(cycles, self.rd_delay.get(addr, 0))

    def add_flip(self, number, info, ecc):
        """An ECC_INJECT armed before the job, aimed at chunk 0 of one vector of sample 0. The
        rows of every other bag are held back, so that vector is the first one written."""
        feature = parse_int(ecc.get("feature", 0))
        bits = [parse_int(b) for b in ecc["bits"]]
        cycles = parse_int(ecc.get("hold", 2000))
        if not 1 <= len(bits) <= 2 or not all(0 <= b <= 71 for b in bits):
            raise CaseError("an ECC flip takes one or two bit positions from 0 to 71")
        if not 0 <= feature <= len(info["tables"]):
            raise CaseError(f"ECC flip feature {feature} outside the job")
        if feature == 0:
            own = set(self.target_beats(info, {"kind": "dense", "sample": 0}))
        else:
            own = set(self.target_beats(info, {"kind": "bag", "table": feature, "sample": 0}))
        for sample in range(info["batch"]):
            for other in range(len(info["tables"]) + 1):
                if (sample, other) == (0, feature):
                    continue
                if other == 0:
                    item = {"kind": "dense", "sample": sample}
                else:
                    if not self.bag_indices(info["tables"][other - 1], sample):
                        raise CaseError(f"sample {sample} feature {other} has no rows to hold back")
                    item = {"kind": "bag", "table": other, "sample": sample}
                for addr in self.target_beats(info, item):
                    if addr in own:
                        raise CaseError(f"sample {sample} feature {other} shares a row beat with the flipped vector")
                    self.rd_delay[addr] = max(cycles, self.rd_delay.get(addr, 0))
        inject = bits[0] | (bits[-1] << 8) | (1 << 16) | ((len(bits) == 2) << 17)
        self.flips[number] = (inject, (0, feature, bits))

    def row_spans(self, info):
        spans = {(t["base"], t["base"] + t["rows"] * t["pitch"]) for t in info["tables"]}
        return sorted(spans)


# Random cases

RANDOM_FORMATS = ("fp32", "fp16", "bf16", "int8", "int4", "fp8_e4m3", "fp8_e5m2")
RANDOM_MODES = ("sum", "mean", "wsum")
RANDOM_BASES = (0x3_4000_0000, 0x0000_FFF8_0000, 0xFFFF_E000_0000, 0x10_0000)

# Share of random FP8 tables whose rows draw all 256 codes. Such a row of D = 128 holds a NaN
# with a chance of 0.63 (E4M3) to 0.95 (E5M2), so the other FP8 tables keep to finite codes
# and most FP8 bags still give real sums
FP8_ALL_CODES_RATE = 0.25

# Faults a job may carry, with their relative weights
FAULTS = {
    "row": 4, "index": 2, "offset": 2, "weight": 2, "dense": 1, "table_array": 1, "desc": 1, "write": 2,
    "index_range": 3, "offset_order": 2, "offset_range": 2, "bad_desc": 2, "bad_entry": 2,
}
FAULT_RATE = 0.3
REJECTING = ("table_array", "desc", "bad_desc", "bad_entry")


def reset_seed(seed):
    """Seeds that reset the engine in mid-traffic and then run their jobs again."""
    return seed % 3 == 2


def pick_features(rng, build):
    n, top = build.array_n, build.f_max
    roll = rng.random()
    if roll < 0.2:
        return int(rng.choice([f for f in range(n, top + 1, n) if f >= 2]))
    if roll < 0.4:
        return int(rng.choice([f for f in range(n + 1, top + 1, n)] or [top]))
    if roll < 0.5:
        return int(rng.choice([2, 3, top - 1, top]))
    if roll < 0.75:
        return int(rng.integers(2, min(top, 12) + 1))
    return int(rng.integers(2, top + 1))


def pick_dim(rng, build):
    if rng.random() < 0.2:
        return int(rng.choice([16, build.d_max]))
    if rng.random() < 0.5:
        return 16 * int(rng.integers(1, min(build.d_max, 64) // 16 + 1))
    return 16 * int(rng.integers(1, build.d_max // 16 + 1))


def row_beats(fmt, dim):
    """Beats a row read takes on average."""
    return fm.row_bytes(fm.FORMAT_NAMES[fmt], dim) / fm.BEAT_BYTES + 1


def pick(rng, choices):
    """One item of a list, which may hold integers wider than 64 bits."""
    return choices[int(rng.integers(0, len(choices)))]


def bad_address(rng, good):
    return pick(rng, [good + 16 * int(rng.integers(1, 4)), good + 4, (1 << 48) + good, 0xFFFF_FFFF_FFFF_FFC0,
                      1 << 63])


def random_tables(rng, features, batch, dim, mode, budget):
    """Table specs with explicit bags, their row lengths scaled to the budget."""
    formats = [str(rng.choice(RANDOM_FORMATS)) for _ in range(features - 1)]
    tables = []
    owners = []
    for t, fmt in enumerate(formats):
        # Share row storage between features to keep the image small
        share = [k for k in owners if formats[k] == fmt]
        if share and rng.random() < 0.6:
            owner = int(rng.choice(share))
            tspec = {"format": fmt, "same_as": owner + 1}
            rows = tables[owner]["rows"]
        else:
            pitch = fm.row_pitch(fm.FORMAT_NAMES[fmt], dim)
            rows = 1 if rng.random() < 0.05 else int(rng.integers(2, max(3, min(512, 16384 // pitch)) + 1))
            tspec = {"format": fmt}
            if fm.FORMAT_NAMES[fmt] in FP8_FORMATS and rng.random() < FP8_ALL_CODES_RATE:
                tspec["values"] = "codes"
            owners.append(t)
        tspec["rows"] = rows
        shape = rng.choice(["empty", "short", "medium", "long"], p=[0.06, 0.44, 0.35, 0.15])
        low, high = {"empty": (0, 0), "short": (0, 3), "medium": (0, 12), "long": (1, 48)}[str(shape)]
        tspec["lengths"] = [int(n) for n in rng.integers(low, high + 1, batch)]
        if mode != "wsum" and rng.random() < 0.3:
            # Weights are read in weighted-sum mode only, so any address must pass
            tspec["entry"] = {"weight_addr": bad_address(rng, 0x40 * int(rng.integers(0, 1 << 20)))}
        tables.append(tspec)

    # Scale the bags to the budget, then give one bag a few hundred rows where it still fits
    beats = [row_beats(t["format"], dim) for t in tables]
    total = sum(sum(t["lengths"]) * b for t, b in zip(tables, beats))
    if total > budget:
        # Round at random, so short bags keep a row as often as the budget allows
        factor = budget / total
        for tspec in tables:
            tspec["lengths"] = [int(n * factor + rng.random()) for n in tspec["lengths"]]
        total = sum(sum(t["lengths"]) * b for t, b in zip(tables, beats))
    room = [t for t, b in enumerate(beats) if 100 * b <= budget - total]
    if room and rng.random() < 0.25:
        t = int(rng.choice(room))
        longest = min(300, int((budget - total) // beats[t]))
        tables[t]["lengths"][int(rng.integers(0, batch))] = int(rng.integers(100, longest + 1))

    for tspec in tables:
        tspec["bags"] = [[int(i) for i in rng.integers(0, tspec["rows"], n)] for n in tspec.pop("lengths")]
        if "same_as" in tspec:
            del tspec["rows"]
    return tables


def table_rows(job, t):
    tspec = job["tables"][t]
    return job["tables"][tspec["same_as"] - 1]["rows"] if "same_as" in tspec else tspec["rows"]


def offsets_of(tspec):
    if "offsets" in tspec:
        return tspec["offsets"]
    offsets = [0]
    for bag in tspec["bags"]:
        offsets.append(offsets[-1] + len(bag))
    return offsets


def add_fault(rng, build, job, name):
    """Add one fault to a job spec. Returns False when the job has nothing it applies to."""
    tables = job["tables"]
    batch = job["batch"]
    resp = str(rng.choice(["slverr", "decerr"]))
    filled = [t for t, tspec in enumerate(tables) if any(tspec["bags"])]
    errors = job.setdefault("errors", [])
    width_bits = 64 if job["idx64"] else 32

    if name == "weight" and job["mode"] != "wsum":
        return False
    if name in ("row", "index", "weight", "index_range") and not filled:
        return False
    if name in ("row", "index", "weight"):
        t = int(rng.choice(filled))
        tspec = tables[t]
        positions = [(s, k) for s, bag in enumerate(tspec["bags"]) for k in range(len(bag))]
        sample, k = positions[int(rng.integers(0, len(positions)))]
        if name == "row":
            rows = table_rows(job, t)
            if not 0 <= tspec["bags"][sample][k] < rows:
                return False
            # A row named by its index, so the fault stays put when offsets are changed too
            item = {"kind": "row", "table": t + 1, "row": tspec["bags"][sample][k], "resp": resp}
            size = fm.row_bytes(fm.FORMAT_NAMES[tspec["format"]], job["dim"])
            if rng.random() < 0.4:
                item["beat"] = int(rng.integers(0, -(-size // fm.BEAT_BYTES)))
            errors.append(item)
        else:
            errors.append({"kind": name, "table": t + 1, "pos": sum(len(b) for b in tspec["bags"][:sample]) + k,
                           "resp": resp})
        return True
    if name == "offset":
        errors.append({"kind": "offset", "table": int(rng.integers(1, len(tables) + 1)),
                       "entry": int(rng.integers(0, batch + 1)), "resp": resp})
        return True
    if name == "dense":
        item = {"kind": "dense", "sample": int(rng.integers(0, batch)), "resp": resp}
        if rng.random() < 0.5:
            size = job["dim"] * (2 if job["dense_bf16"] else 4)
            item["beat"] = int(rng.integers(0, -(-size // fm.BEAT_BYTES)))
        errors.append(item)
        return True
    if name == "table_array":
        errors.append({"kind": "table_array", "table": int(rng.integers(1, len(tables) + 1)), "resp": resp})
        return True
    if name == "desc":
        errors.append({"kind": "desc", "resp": resp})
        return True
    if name == "write":
        pitch = fm.output_pitch(len(tables) + 1, job["dim"], job["dense_first"], job["out_bf16"])
        errors.append({"kind": "write", "sample": int(rng.integers(0, batch)),
                       "beat": int(rng.integers(0, pitch // fm.BEAT_BYTES)), "resp": resp})
        return True
    if name == "index_range":
        t = int(rng.choice(filled))
        bags = tables[t]["bags"]
        sample = int(rng.choice([s for s, bag in enumerate(bags) if bag]))
        rows = table_rows(job, t)
        choices = [rows, rows + int(rng.integers(1, 1000)), -1, -(1 << (width_bits - 1))]
        if width_bits == 64:
            choices += [(1 << 32) + int(rng.integers(0, rows)), -(1 << 40)]
        bags[sample][int(rng.integers(0, len(bags[sample])))] = pick(rng, choices)
        return True
    if name in ("offset_order", "offset_range"):
        t = int(rng.integers(0, len(tables)))
        offsets = list(offsets_of(tables[t]))
        last = offsets[-1]
        entry = int(rng.integers(0, batch + 1))
        if name == "offset_range":
            choices = [-1, -int(rng.integers(1, 1 << 20))]
            if width_bits == 64:
                choices += [1 << 32, (1 << 32) + offsets[entry], 1 << 62, -(1 << 63)]
            else:
                choices += [-(1 << 31)]
            offsets[entry] = pick(rng, choices)
        else:
            # Make the entry exceed its successor or fall below its predecessor, staying inside the list
            if entry < batch and 0 <= offsets[entry + 1] < last:
                offsets[entry] = int(rng.integers(offsets[entry + 1] + 1, last + 1))
            elif entry > 0 and 0 < offsets[entry - 1] <= last:
                offsets[entry] = int(rng.integers(0, offsets[entry - 1]))
            else:
                return False
        tables[t]["offsets"] = offsets
        return True
    if name == "bad_desc":
        choices = {
            "batch": [0],
            "tables": [0, build.f_max, 255],
            "dim": [0, 8, 24, job["dim"] + 8, build.d_max + 16, 0xFFF0],
            "flags": [(job["flags"] & ~3) | 3, job["flags"] | 0xC0, job["flags"] | 0x80],
            "dense_addr": None, "out_addr": None, "table_addr": None,
        }
        field_name = str(rng.choice(list(choices)))
        if choices[field_name] is None:
            value = bad_address(rng, 0x40 * int(rng.integers(0, 1 << 20)))
        else:
            value = pick(rng, choices[field_name])
        job.setdefault("desc", {})[field_name] = value
        return True
    if name == "bad_entry":
        t = int(rng.integers(0, len(tables)))
        choices = ["format", "dim", "base", "index_addr", "offset_addr"]
        if job["mode"] == "wsum":
            choices.append("weight_addr")
        field_name = str(rng.choice(choices))
        if field_name == "format":
            value = int(rng.integers(max(fm.FORMAT_NAMES.values()) + 1, 256))
        elif field_name == "dim":
            value = pick(rng, [0, job["dim"] + 16, job["dim"] - 16, job["dim"] + 1])
        else:
            value = bad_address(rng, 0x40 * int(rng.integers(0, 1 << 20)))
        tables[t].setdefault("entry", {})[field_name] = value
        return True
    raise CaseError(f"unknown fault {name}")


def job_options(rng, batch, dim, mode):
    kind = str(rng.choice(["normal", "edge", "int"], p=[0.45, 0.4, 0.15]))
    return {
        "tag": int(rng.integers(0, 1 << 32)),
        "batch": batch,
        "dim": dim,
        "mode": mode,
        "idx64": bool(rng.random() < 0.5),
        "out_bf16": bool(rng.random() < 0.5),
        "dense_first": bool(rng.random() < 0.5),
        "dense_bf16": bool(rng.random() < 0.5),
        "values": kind,
    }


def random_job(rng, build, shape, budget, rejectable, cycles=12000, slot_shared=False):
    dim = pick_dim(rng, build)
    features = pick_features(rng, build)
    if shape is not None:
        features, dim = shape
    blocks = -(-features // build.array_n)
    tiles = blocks * (blocks + 1) // 2
    batch = int(rng.integers(1, 7)) if rng.random() < 0.85 else int(rng.integers(7, 17))
    batch = max(1, min(batch, cycles // (tiles * dim)))
    mode = str(rng.choice(RANDOM_MODES))
    job = job_options(rng, batch, dim, mode)
    job["flags"] = (fm.MODE_NAMES[mode] | (fm.FLAG_IDX64 if job["idx64"] else 0)
                    | (fm.FLAG_OUT_BF16 if job["out_bf16"] else 0) | (fm.FLAG_DENSE_FIRST if job["dense_first"] else 0)
                    | (fm.FLAG_DENSE_BF16 if job["dense_bf16"] else 0))
    job["tables"] = random_tables(rng, features, batch, dim, mode, budget)

    # Faults, then a slow row now and then so bags finish out of order. A read error on a
    # descriptor slot that another job reuses would hit that job too
    names = [name for name in FAULTS if not (slot_shared and name == "desc")]
    weights = np.array([FAULTS[n] for n in names], dtype=float)
    if rng.random() < FAULT_RATE:
        count = 1 if rng.random() < 0.7 else 2
        while count:
            name = str(rng.choice(names, p=weights / weights.sum()))
            if name in REJECTING and not rejectable:
                continue
            if add_fault(rng, build, job, name):
                count -= 1
    filled = [t for t, tspec in enumerate(job["tables"]) if any(tspec["bags"])]
    if filled and rng.random() < 0.15:
        t = int(rng.choice(filled))
        row = int(rng.choice([i for bag in job["tables"][t]["bags"] for i in bag]))
        if 0 <= row < table_rows(job, t):
            job["delays"] = [{"kind": "row", "table": t + 1, "row": row, "cycles": int(rng.integers(200, 3000))}]
    del job["flags"]
    return job


# Scenarios a random case can carry besides its jobs, each drawn with its own chance
SCENARIO_RATES = {"wrap": 0.3, "stop": 0.3, "cq_full": 0.06, "stray": 0.5, "ecc": 0.2,
                  "doorbell_err": 0.1, "cycle": 0.15}
CQ_FULL_JOBS = (17, 20)
STOP_RING_MIN = 6
STRAY_CYCLES = 1500
STRAY_B_LATENCY = 200
ECC_HOLD = 1000
ECC_ROWS = 32


def pick_scenarios(seed, jobs):
    """What a random case does besides its jobs. It depends on the seed alone, so every build
    runs the same scenarios."""
    rng = np.random.default_rng(seed + 2000029)
    drawn = {name: bool(rng.random() < rate) for name, rate in SCENARIO_RATES.items()}
    plan = {"jobs": jobs, "ring_size": None, "stop": False, "cq_full": False, "ecc_job": None,
            "stray": drawn["stray"], "checks": [name for name in ("doorbell_err", "cycle") if drawn[name]]}

    # Seeds that reset carry no STOP or full-queue check, because the testbench then expects
    # the reset to cut one of them off
    if reset_seed(seed):
        drawn["stop"] = drawn["cq_full"] = False

    # A full completion queue needs every job in the ring before the first pop
    if drawn["cq_full"]:
        plan["cq_full"] = True
        plan["jobs"] = int(rng.integers(CQ_FULL_JOBS[0], CQ_FULL_JOBS[1] + 1))
        return plan
    count = plan["jobs"]

    # A ring of fewer slots than jobs is refilled as completions are popped
    if drawn["wrap"] and count >= 2:
        low = STOP_RING_MIN if drawn["stop"] and count >= STOP_RING_MIN else 2
        plan["ring_size"] = int(rng.integers(low, count + 1))

    # STOP is set at the first descriptor fetch and rings for one more job, which needs room
    # in the ring and more jobs than can be in flight
    ring = plan["ring_size"] or count + 1
    plan["stop"] = drawn["stop"] and count >= STOP_RING_MIN and ring >= STOP_RING_MIN

    # A flip goes into one job that the testbench submits alone to an idle engine
    if drawn["ecc"] and count >= 2:
        plan["ecc_job"] = int(rng.integers(1, count))
    return plan


def random_job_count(seed, jobs, scenarios=False):
    plan = pick_scenarios(seed, jobs) if scenarios else None
    count = plan["jobs"] if plan else jobs
    return count + len(hot_slots(seed, count, plan))


# Pin and unpin jobs between the gather jobs of a random case
HOT_SEED_RATE = 0.6
HOT_LOOKUP_RATE = 0.7
HOT_PIN_RATE = 0.35
HOT_UNPIN_RATE = 0.2
HOT_UNPIN_ALL_RATE = 0.1
HOT_FAULT_RATE = 0.15
HOT_ENTRIES_MAX = 24


def hot_slots(seed, count, plan):
    """(gather position, kind) of every pin and unpin job of a random case, from the seed
    alone. Cases that check STOP, fill the completion queue or flip scratchpad bits get none,
    because those checks count on the gather jobs alone."""
    if plan and (plan["stop"] or plan["cq_full"] or plan["ecc_job"] is not None):
        return []
    rng = np.random.default_rng(seed + 5000011)
    if rng.random() >= HOT_SEED_RATE:
        return []
    slots = []
    pinned = False
    for position in range(count):
        roll = rng.random()
        if pinned and roll < HOT_UNPIN_ALL_RATE:
            slots.append((position, "unpin_all"))
        elif pinned and roll < HOT_UNPIN_ALL_RATE + HOT_UNPIN_RATE:
            slots.append((position, "unpin"))
        if rng.random() < HOT_PIN_RATE or (position == 0 and count > 1 and not slots):
            slots.append((position, "pin"))
            pinned = True
    return slots


def random_rows(rng, job, count):
    """(table, row) pairs of a gather spec, mostly rows its bags look up."""
    looked_up = []
    for t, tspec in enumerate(job["tables"]):
        rows = table_rows(job, t)
        looked_up += [(t + 1, int(i)) for bag in tspec["bags"] for i in bag if 0 <= i < rows]
    picks = []
    for _ in range(count):
        if looked_up and rng.random() < 0.8:
            picks.append(looked_up[int(rng.integers(0, len(looked_up)))])
        else:
            t = int(rng.integers(0, len(job["tables"])))
            picks.append((t + 1, int(rng.integers(0, table_rows(job, t)))))
    return picks


def add_hot_jobs(case, seed, slots):
    """Put pin and unpin jobs between the gather jobs and set flags[6] on most gathers. A pin
    list names rows of the gathers up to the next unpin-all, with repeats, rows that no bag
    looks up, rows that fill a set and now and then a bad entry or a failing read."""
    if not slots:
        return
    rng = np.random.default_rng(seed + 5000029)
    gathers = case["jobs"]
    for job in gathers:
        job["hot"] = bool(rng.random() < HOT_LOOKUP_RATE)

    # Final job numbers of the gathers
    order = []
    for position, job in enumerate(gathers):
        order += [("hot", kind) for p, kind in slots if p == position]
        order.append(("gather", position))
    number = {item[1]: k for k, item in enumerate(order) if item[0] == "gather"}

    jobs = []
    pinned = []
    for k, (what, value) in enumerate(order):
        if what == "gather":
            jobs.append(gathers[value])
            continue
        tag = int(rng.integers(0, 1 << 32))
        if value == "unpin_all":
            jobs.append({"kind": "unpin_all", "tag": tag})
            pinned = []
            continue
        if value == "unpin":
            chosen = [pinned[int(rng.integers(0, len(pinned)))] for _ in range(int(rng.integers(1, 5)))] if pinned else []
            jobs.append({"kind": "unpin", "tag": tag, "entries": chosen or [dict(pinned_stub(gathers, number))]})
            continue

        # Rows of the gathers up to the next unpin-all
        ahead = []
        for later in order[k + 1:]:
            if later == ("hot", "unpin_all"):
                break
            if later[0] == "gather" and gathers[later[1]]["tables"]:
                ahead.append(later[1])
        if not ahead:
            ahead = [len(gathers) - 1]
        entries = []
        for _ in range(int(rng.integers(1, HOT_ENTRIES_MAX + 1))):
            g = ahead[int(rng.integers(0, len(ahead)))]
            table, row = random_rows(rng, gathers[g], 1)[0]
            entries.append({"job": number[g], "table": table, "row": row})
        if rng.random() < 0.3:
            entries.insert(int(rng.integers(0, len(entries) + 1)), dict(entries[int(rng.integers(0, len(entries)))]))
        if rng.random() < 0.25:
            # Rows of one set, one more than a set holds now and then
            ref = entries[int(rng.integers(0, len(entries)))]
            for skip in range(int(rng.integers(2, 6))):
                entries.append({"job": ref["job"], "table": ref["table"],
                                "row": {"same_set_as": dict(ref), "skip": skip, "fallback": ref["row"]}})
        job = {"kind": "pin", "tag": tag, "entries": entries}
        if rng.random() < HOT_FAULT_RATE:
            fault = str(rng.choice(["list", "row", "format", "dim", "align", "reject"]))
            position = int(rng.integers(0, len(entries)))
            if fault == "reject":
                job["desc"] = pick(rng, [{"batch": 0}, {"table_addr": 0x40 * int(rng.integers(0, 1 << 20)) + 16},
                                         {"table_addr": 1 << 48}])
            elif fault == "list":
                job["list_errors"] = [{"entry": position, "resp": str(rng.choice(["slverr", "decerr"]))}]
            elif fault == "row":
                job["row_errors"] = [{"entry": position, "resp": str(rng.choice(["slverr", "decerr"]))}]
            elif fault == "format":
                entries[position]["set_format"] = int(rng.integers(7, 256))
            elif fault == "dim":
                entries[position]["set_dim"] = pick(rng, [0, 8, 24, 4096])
            else:
                entries[position]["addr_offset"] = pick(rng, [4, 8, 1 << 48])
        pinned += [entry for entry in entries if isinstance(entry["row"], int) and len(entry) == 3]
        jobs.append(job)
    case["jobs"] = jobs


def pinned_stub(gathers, number):
    """An unpin entry for a row that was never pinned."""
    g = len(gathers) - 1
    return {"job": number[g], "table": 1, "row": 0}


def random_ecc_job(rng, build, hold):
    """One sample whose bags all have rows, so every vector but the flipped one can be held back.
    The flip takes the dense vector, or in sum mode a table vector among the first four bags
    whose bags up to it fit in the four accumulators, so that it enters the release window
    ahead of the held bags."""
    features = int(rng.integers(2, min(build.f_max, 32) + 1))
    if rng.random() < 0.5:
        feature = int(rng.integers(1, min(features, 4)))
        dim = 16 * int(rng.integers(1, min(4 // (feature + 1) * 4, build.d_max // 16) + 1))
        mode = "sum"
    else:
        feature = 0
        dim = pick_dim(rng, build)
        mode = str(rng.choice(RANDOM_MODES))
    job = job_options(rng, 1, dim, mode)
    longest = max(1, ECC_ROWS // (features - 1))
    job["tables"] = []
    for _ in range(features - 1):
        fmt = str(rng.choice(RANDOM_FORMATS))
        rows = int(rng.integers(1, 17))
        job["tables"].append({"format": fmt, "rows": rows,
                              "bags": [[int(i) for i in rng.integers(0, rows, int(rng.integers(1, longest + 1)))]]})
    bits = sorted(int(b) for b in rng.choice(72, 1 if rng.random() < 0.5 else 2, replace=False))
    job["ecc"] = {"feature": feature, "bits": bits, "hold": hold}
    return job


def job_rejects(job):
    return ("desc" in job or any(item["kind"] in ("desc", "table_array") for item in job.get("errors", []))
            or any(set(t.get("entry", {})) - {"weight_addr"} for t in job["tables"]))


def traffic_cycles(build, jobs, b_latency):
    """Lower bounds of the cycles with a row burst open and with a write open, from the jobs
    that are not rejected. A row beat takes a cycle of its open burst, and the row of every
    sample waits at least b_latency for its response, with samples a tile sequence apart."""
    rows = 0
    written = 0
    n = build.array_n
    for job in jobs:
        if job_rejects(job):
            continue
        dim = job["dim"]
        rows += job["batch"] * (-(-dim * (2 if job["dense_bf16"] else 4) // fm.BEAT_BYTES))
        for tspec in job["tables"]:
            rows += sum(len(bag) for bag in tspec["bags"]) * row_beats(tspec["format"], dim)
        features = len(job["tables"]) + 1
        blocks = -(-features // n)
        tiles = blocks * (blocks + 1) // 2 - (1 if features % n == 1 else 0)
        written += job["batch"] * min(b_latency, tiles * dim)
    return rows, written


def add_scenarios(case, plan, seed, build):
    rng = np.random.default_rng(seed + 3000017)
    count = len(case["jobs"])
    checks = list(plan["checks"])
    if plan["ring_size"] is not None:
        case["ring_size"] = plan["ring_size"]
    if plan["stop"]:
        checks.append("stop_idle")
    if plan["cq_full"]:
        checks.append("cq_full")
    if checks:
        case["checks"] = checks

    # Each stray response goes out within 400 cycles of open bursts after the one before. Each
    # one asked for is given 1,500 such cycles, which leaves room for jobs cut short by errors.
    # Slow write responses keep writes open for the stray B responses
    if plan["stray"]:
        b_low = int(rng.integers(STRAY_B_LATENCY, 2 * STRAY_B_LATENCY))
        rows, written = traffic_cycles(build, case["jobs"], b_low)
        r_most = min(4, int(rows // STRAY_CYCLES))
        b_most = min(2, int(written // STRAY_CYCLES)) if rng.random() < 0.6 else 0
        if b_most:
            case["timing"]["b_latency"] = [b_low, b_low + int(rng.integers(0, 200))]
        stray = {"r": int(rng.integers(1, r_most + 1)) if r_most else 0,
                 "b": int(rng.integers(1, b_most + 1)) if b_most else 0}
        if stray["r"] or stray["b"]:
            case["stray"] = stray


def scenario_summary(case):
    count = len(case["jobs"])
    parts = [f"{count} jobs"]
    if "ring_size" in case:
        parts.append(f"ring of {case['ring_size']}")
    parts += [name for name in case.get("checks", [])]
    if "stray" in case:
        parts.append(f"{case['stray']['r']} stray R and {case['stray']['b']} stray B")
    for k, job in enumerate(case["jobs"]):
        if "ecc" in job:
            parts.append(f"ECC bits {job['ecc']['bits']} on job {k} feature {job['ecc']['feature']}")
    if case.get("reset_mid"):
        parts.append("reset in mid-traffic")
    return ", ".join(parts)


def random_case(seed, build, jobs, budget, scenarios=False, backward=False):
    rng = np.random.default_rng(seed + 1000003)
    case = {"description": f"random jobs from seed {seed}", "jobs": []}
    case["base"] = int(rng.choice(RANDOM_BASES))
    stall = 30 if rng.random() < 0.8 else 70
    lat_min = int(rng.integers(1, 30))
    case["timing"] = {
        "rd_latency": [lat_min, lat_min + int(rng.integers(0, 170))],
        "ar_stall": int(rng.integers(0, stall)),
        "r_gap": int(rng.integers(0, stall)),
        "interleave": int(rng.integers(0, 101)),
        "aw_stall": int(rng.integers(0, stall)),
        "w_stall": int(rng.integers(0, stall)),
        "b_latency": [1, 1 + int(rng.integers(0, 60))],
    }
    if reset_seed(seed):
        case["reset_mid"] = True

    # More jobs share the same row and interaction budget. A case that fills the completion
    # queue takes half of it, to make up for the fixed cost of every job, and so does a ring
    # that holds no more than two waiting jobs, because its jobs barely overlap
    plan = pick_scenarios(seed, jobs) if scenarios else None
    count = plan["jobs"] if plan else jobs
    ring = (plan["ring_size"] if plan else None) or count + 1
    share = count * (2 if plan and (plan["cq_full"] or ring <= 3) else 1)
    job_budget = budget // share
    cycles = 12000 * jobs // share

    # The first job of each seed takes one of the edge shapes in turn. It is never rejected on a
    # seed that resets, because the reset waits for half of the output to be written, nor when
    # STOP is set, because STOP must find it in flight
    n = build.array_n
    edges = [(build.f_max, build.d_max), (2, build.d_max), (n + 1, 16), (build.f_max, 16),
             (min(2 * n + 1, build.f_max), 64), (n, build.d_max), (2, 16), (min(2 * n, build.f_max), 32)]
    for number in range(count):
        if plan and number == plan["ecc_job"]:
            hold = ECC_HOLD + 8 * case["timing"]["rd_latency"][1]
            case["jobs"].append(random_ecc_job(rng, build, hold))
            continue
        shape = edges[(seed - 1) % len(edges)] if number == 0 else None
        rejectable = number != 0 or not (reset_seed(seed) or (plan and plan["stop"]))
        shared = number >= ring or number + ring < count
        case["jobs"].append(random_job(rng, build, shape, job_budget, rejectable, cycles, shared))
    if plan:
        add_scenarios(case, plan, seed, build)
    add_hot_jobs(case, seed, hot_slots(seed, count, plan))
    # The STOP, full queue and scratchpad flip checks count on the gather jobs
    # alone, as for the pin jobs
    if backward and not (plan and (plan["stop"] or plan["cq_full"] or plan["ecc_job"] is not None)):
        case["description"] += " with backward jobs"
        add_backward_jobs(case, seed, build)
    return case


# Backward jobs between the jobs of a random case
BACKWARD_JOB_RATE = 0.5
BACKWARD_RING_RATE = 0.35
BACKWARD_SHARE_RATE = 0.5
BACKWARD_FAULT_RATE = 0.3
BACKWARD_INJECT_RATE = 0.15
BACKWARD_FAULTS = {"dy": 3, "row": 3, "row_write": 2, "index_range": 2, "offset_order": 1, "index": 1, "weight": 1,
                   "format": 1}
BACKWARD_LOOKUPS = 320


def renumber_jobs(value, position, seen=None):
    """Move every job reference at or past a position one job on, for a job put in there. Pin and
    unpin lists can share entry objects, so each object moves once."""
    seen = set() if seen is None else seen
    if id(value) in seen:
        return
    seen.add(id(value))
    if isinstance(value, list):
        for item in value:
            renumber_jobs(item, position, seen)
    elif isinstance(value, dict):
        if "job" in value and "table" in value and isinstance(value["job"], int) and value["job"] >= position:
            value["job"] += 1
        for item in value.values():
            renumber_jobs(item, position, seen)


def insert_job(case, position, job):
    renumber_jobs(case["jobs"], position)
    case["jobs"].insert(position, job)


def fp32_tables(case, before):
    """(job, table, rows, D) of the FP32 gather tables with rows of their own, in jobs before a
    position."""
    found = []
    for number, job in enumerate(case["jobs"][:before]):
        if job.get("kind", "gather") != "gather":
            continue
        for t, tspec in enumerate(job["tables"]):
            if tspec.get("format") == "fp32" and "rows" in tspec and "same_as" not in tspec \
                    and "entry" not in tspec and "desc" not in job:
                found.append((number, t + 1, tspec["rows"], job["dim"]))
    return found


def backward_bags(rng, batch, rows, number, table, lookups):
    """Bags that draw from a few hot rows, from rows of one grad set and from the whole table."""
    hot = [int(i) for i in rng.integers(0, rows, int(rng.integers(1, 17)))]
    fill = rng.random() < 0.4
    ref = hot[0]
    bags = []
    for _ in range(batch):
        length = int(rng.integers(0, max(1, 2 * lookups // batch) + 1)) if rng.random() > 0.08 else 0
        bag = []
        for _ in range(length):
            roll = rng.random()
            if roll < 0.45:
                bag.append(hot[int(rng.integers(0, len(hot)))])
            elif roll < 0.6 and fill:
                bag.append({"same_grad_set_as": {"job": number, "table": table, "row": ref},
                            "skip": int(rng.integers(0, 6)), "fallback": ref})
            else:
                bag.append(int(rng.integers(0, rows)))
        bags.append(bag)
    return bags


def random_backward(rng, build, case, number, shared=None):
    """A backward job at a job number, on its own tables or on the rows of an earlier gather."""
    choices = fp32_tables(case, number)
    if shared is None and choices and rng.random() < BACKWARD_SHARE_RATE:
        shared = choices[int(rng.integers(0, len(choices)))]
    dim = shared[3] if shared else pick_dim(rng, build)
    tables = int(rng.integers(1, min(4, build.f_max - 1) + 1))
    batch = int(rng.integers(1, 9))
    mode = str(rng.choice(RANDOM_MODES))
    job = {"kind": "backward", "tag": int(rng.integers(0, 1 << 32)), "batch": batch, "dim": dim, "mode": mode,
           "idx64": bool(rng.random() < 0.5), "dy_bf16": bool(rng.random() < 0.5),
           "values": str(rng.choice(["normal", "edge", "int"], p=[0.5, 0.35, 0.15])), "tables": []}
    lookups = max(4, BACKWARD_LOOKUPS * 64 // max(dim, 64) // tables)
    for t in range(tables):
        if shared and (t == 0 or rng.random() < 0.5):
            tspec = {"rows_of": {"job": shared[0], "table": shared[1]}}
            rows = shared[2]
        elif t and rng.random() < 0.3:
            tspec = {"same_as": int(rng.integers(1, t + 1))}
            rows = job["tables"][tspec["same_as"] - 1]["rows_count"]
        else:
            rows = int(rng.integers(2, 513))
            tspec = {"rows": rows}
        tspec["bags"] = backward_bags(rng, batch, rows, number, t + 1, lookups)
        tspec["rows_count"] = rows
        job["tables"].append(tspec)

    # Faults, and now and then a flip into the first accumulator word
    faulty = rng.random() < BACKWARD_FAULT_RATE
    if faulty:
        add_backward_fault(rng, job, str(rng.choice(list(BACKWARD_FAULTS),
                                                    p=np.array(list(BACKWARD_FAULTS.values())) / sum(BACKWARD_FAULTS.values()))))
    elif rng.random() < BACKWARD_INJECT_RATE:
        bits = sorted(int(b) for b in rng.choice(72, 1 if rng.random() < 0.5 else 2, replace=False))
        job["grad_inject"] = {"bits": bits, "codeword": int(rng.integers(0, 32))}
    for tspec in job["tables"]:
        del tspec["rows_count"]
    return job


def add_backward_fault(rng, job, name):
    tables = job["tables"]
    resp = str(rng.choice(["slverr", "decerr"]))
    filled = [(t, s) for t, tspec in enumerate(tables) for s, bag in enumerate(tspec["bags"]) if bag]
    errors = job.setdefault("errors", [])
    if name == "format":
        tables[int(rng.integers(0, len(tables)))]["entry"] = {"format": int(rng.integers(1, 7))}
        return
    if not filled:
        return
    t, sample = filled[int(rng.integers(0, len(filled)))]
    bag = tables[t]["bags"][sample]
    pos = int(rng.integers(0, len(bag)))
    if name == "dy":
        errors.append({"kind": "dy", "sample": sample, "table": t + 1, "resp": resp})
    elif name in ("row", "row_write") and isinstance(bag[pos], int):
        item = {"kind": name, "table": t + 1, "row": bag[pos], "resp": resp}
        if job["dim"] > 16 and rng.random() < 0.5:
            item["beat"] = int(rng.integers(0, job["dim"] // 16))
        errors.append(item)
    elif name == "index_range":
        bag[pos] = 100000 + int(rng.integers(0, 1000)) if rng.random() < 0.5 else -1
    elif name == "offset_order" and len(job["tables"][t]["bags"]) > 1:
        offsets = offsets_of(tables[t])
        entry = int(rng.integers(1, len(offsets) - 1)) if len(offsets) > 2 else 1
        offsets = list(offsets)
        offsets[entry] = offsets[-1] + 1
        tables[t]["offsets"] = offsets
    elif name in ("index", "weight") and (name == "index" or job["mode"] == "wsum"):
        errors.append({"kind": name, "table": t + 1, "pos": sum(len(b) for b in tables[t]["bags"][:sample]) + pos,
                       "resp": resp})


def add_backward_jobs(case, seed, build):
    """Put backward jobs between the jobs of a random case, and now and then a ring of gather,
    pin, backward, gather, unpin and backward on the rows of one FP32 gather table."""
    rng = np.random.default_rng(seed + 6000011)
    count = len(case["jobs"])
    for position in sorted(int(p) for p in rng.integers(0, count + 1, int(rng.integers(1, 4)))):
        position += len(case["jobs"]) - count
        if rng.random() < BACKWARD_JOB_RATE or position == len(case["jobs"]):
            insert_job(case, position, random_backward(rng, build, case, position))
    choices = fp32_tables(case, len(case["jobs"]))
    if choices and rng.random() < BACKWARD_RING_RATE:
        number, table, rows, dim = choices[int(rng.integers(0, len(choices)))]
        shared = (number, table, rows, dim)
        pinned = [{"job": number, "table": table, "row": int(i)} for i in rng.integers(0, rows, int(rng.integers(1, 9)))]
        looked_up = [[entry["row"] for entry in pinned] + [int(i) for i in rng.integers(0, rows, 3)]]
        position = number + 1
        ring = [{"kind": "pin", "tag": int(rng.integers(0, 1 << 32)), "entries": pinned},
                random_backward(rng, build, case, position + 1, shared),
                {"tag": int(rng.integers(0, 1 << 32)), "batch": 1, "dim": dim, "hot": True,
                 "tables": [{"rows_of": {"job": number, "table": table}, "bags": looked_up}]},
                {"kind": "unpin", "tag": int(rng.integers(0, 1 << 32)), "entries": [dict(e) for e in pinned]},
                random_backward(rng, build, case, position + 4, shared)]
        for k, job in enumerate(ring):
            insert_job(case, position + k, job)
    case["allow_unchecked_reads"] = True


# Case intent

def check_expectations(builder, results):
    """Compare the model's completions with what each directed job was written to provoke."""
    misses = []
    for k, (spec, result) in enumerate(zip(builder.job_specs, results)):
        want = spec.get("expect")
        if want is None:
            continue
        got = result.completion
        if "code" in want:
            code = want["code"]
            code = 0 if code in (0, "none") else ERR_CODES[code]
            if got.code != code:
                misses.append(f"job {k}: first error code {got.code}, expected {code}")
        if "errors" in want:
            bits = sum(1 << (ERR_CODES[name] - 1) for name in want["errors"])
            if got.errors != bits:
                misses.append(f"job {k}: error bits 0x{got.errors:02x}, expected 0x{bits:02x}")
        for name, value in (("sample", got.sample_min), ("feature", got.feature), ("poisoned", got.poisoned),
                            ("tag", got.tag)):
            if name in want and value != parse_int(want[name]):
                misses.append(f"job {k}: {name} {value}, expected {parse_int(want[name])}")
        if "hits" in want and len(result.hot_hits) != parse_int(want["hits"]):
            misses.append(f"job {k}: {len(result.hot_hits)} hits, expected {parse_int(want['hits'])}")
        if "bursts" in want and len(result.row_bursts) != parse_int(want["bursts"]):
            misses.append(f"job {k}: {len(result.row_bursts)} row bursts, expected {parse_int(want['bursts'])}")
        if "outcomes" in want:
            names = [OUTCOME_NAMES.get(code, fm.ERR_NAMES.get(code)) for code in result.outcomes]
            if names != want["outcomes"]:
                misses.append(f"job {k}: entry outcomes {names}, expected {want['outcomes']}")
        if "rejected" in want and bool(result.rejected) != bool(want["rejected"]):
            misses.append(f"job {k}: rejected {bool(result.rejected)}, expected {bool(want['rejected'])}")
        backward = {"groups": len(result.grad_groups), "rows_written": len(result.grad_writes),
                    "contrib": result.grad_contrib, "merged": result.grad_merged, "hot_updated": result.hot_updated,
                    "entries": [len(group.entries) for group in result.grad_groups]}
        for name, value in backward.items():
            if name in want and value != want[name]:
                misses.append(f"job {k}: {name} {value}, expected {want[name]}")
    want = builder.case.get("expect_grad_regs")
    if want is not None:
        got = dict(zip(GRAD_REGISTERS, builder.engine.grad.registers() + [builder.engine.hot.counts["updated"]]))
        for name, value in want.items():
            if got[name] != parse_int(value):
                misses.append(f"{name} {got[name]}, expected {parse_int(value)}")
    if builder.grad_unchecked and not builder.case.get("allow_unchecked_reads", False):
        misses.append(f"{len(builder.grad_unchecked)} written beats have reads that may be left out")
    want = builder.case.get("expect_hot_regs")
    if want is not None:
        got = dict(zip(HOT_REGISTERS, builder.engine.hot.registers()))
        for name, value in want.items():
            if got[name] != parse_int(value):
                misses.append(f"{name} {got[name]}, expected {parse_int(value)}")
    if misses:
        raise CaseError("the model does not give what the case was written for: " + "; ".join(misses))


def measure_line(builder, results, measure):
    kind = measure["kind"]
    if kind == "gather":
        # A target of null asks for the figure alone, written as a target of zero
        target = measure.get("target", 0.9)
        return f"measure gather {0.0 if target is None else float(target)} 0.0\n"

    # Overlap: steady-state cycles per sample against the larger of the gather and tile times
    result = results[0]
    desc = result.desc
    build = builder.build
    beats = 0
    for sample in range(desc.batch):
        size = desc.dim * (2 if desc.dense_bf16 else 4)
        beats += len(beats_of(desc.dense_addr + sample * size, size))
        for t, table in enumerate(result.tables):
            pitch = fm.row_pitch(table.fmt, desc.dim)
            size = fm.row_bytes(table.fmt, desc.dim)
            for index in result.bags[sample][t + 1].indices:
                beats += len(beats_of(table.base + index * pitch, size))
    gather = beats / desc.batch / build.num_rd_ports
    blocks = -(-desc.features // build.array_n)
    tiles = blocks * (blocks + 1) // 2 - (1 if desc.features % build.array_n == 1 else 0)
    overhead = parse_int(measure.get("overhead", 0))
    bound = max(gather, tiles * desc.dim + overhead)
    print(f"gen: overlap bound {bound:.0f} cycles per sample: gather {gather:.0f}, {tiles} tiles x D {desc.dim} "
          f"+ overhead {overhead}")
    return f"measure overlap {bound:.1f} {float(measure.get('tolerance', 1.05))}\n"


# Output files

def beat_hex(data):
    return bytes(data)[::-1].hex()


def write_outputs(out_dir, builder, results, timing, doorbells):
    build = builder.build
    mem = builder.mem
    case = builder.case
    os.makedirs(out_dir, exist_ok=True)

    with open(os.path.join(out_dir, "mem.hex"), "w") as f:
        for addr in sorted(mem.beats):
            f.write(f"{addr:012x} {beat_hex(mem.beats[addr])}\n")
    with open(os.path.join(out_dir, "desc.hex"), "w") as f:
        for info, image in zip(builder.jobs, builder.desc_images):
            f.write(f"{info['desc_addr']:012x} {beat_hex(image)}\n")
    with open(os.path.join(out_dir, "rd_err.txt"), "w") as f:
        for addr in sorted(mem.rd_err):
            f.write(f"{addr:012x} {mem.rd_err[addr]}\n")
    with open(os.path.join(out_dir, "wr_err.txt"), "w") as f:
        for addr in sorted(mem.wr_err):
            f.write(f"{addr:012x} {mem.wr_err[addr]}\n")
    with open(os.path.join(out_dir, "rd_delay.txt"), "w") as f:
        for addr in sorted(builder.rd_delay):
            f.write(f"{addr:012x} {builder.rd_delay[addr]}\n")
    with open(os.path.join(out_dir, "patch.hex"), "w") as f:
        for number, addr, data in builder.patch_lines:
            f.write(f"{number} {addr:012x} {beat_hex(data)}\n")

    # Row bursts (ARID bit 6 clear) of the whole case, as beat address and beat count (ARLEN + 1)
    with open(os.path.join(out_dir, "row_bursts.txt"), "w") as f:
        for result in results:
            for addr, beats in result.row_bursts:
                f.write(f"{addr:012x} {beats}\n")

    # Reads that the engine may or may not issue, which the testbench accepts either way
    with open(os.path.join(out_dir, "row_bursts_optional.txt"), "w") as f:
        for result in results:
            for addr, beats in result.optional_bursts:
                f.write(f"{addr:012x} {beats}\n")
    write_grad_outputs(out_dir, builder, results)

    expected = []
    for result in results:
        expected.extend(result.output_beats())
    expected.sort()
    with open(os.path.join(out_dir, "expect.hex"), "w") as f:
        for addr, data in expected:
            f.write(f"{addr:012x} {beat_hex(data)}\n")
    with open(os.path.join(out_dir, "cq.txt"), "w") as f:
        for result in results:
            f.write(result.completion.line() + "\n")

    with open(os.path.join(out_dir, "config.txt"), "w") as f:
        f.write(f"seed {builder.seed}\n")
        f.write(f"build {build.num_rd_ports} {build.ids_per_port} {build.array_n} {build.d_max} {build.f_max}\n")
        f.write(f"hot {build.hot_sets} {build.hot_ways} {build.hot_beats}\n")
        f.write(f"grad {build.grad_words} {build.grad_sets} {build.grad_ways}\n")
        f.write(f"ring {builder.ring_base:012x} {builder.ring_size} {len(results)}\n")
        f.write(f"doorbells {len(doorbells)} {' '.join(str(d) for d in doorbells)}\n")
        lat = timing["rd_latency"]
        f.write(f"rd_timing {lat[0]} {lat[1]} {timing['ar_stall']} {timing['r_gap']} {timing['interleave']}\n")
        blat = timing["b_latency"]
        f.write(f"wr_timing {timing['aw_stall']} {timing['w_stall']} {blat[0]} {blat[1]}\n")
        for k, result in enumerate(results):
            desc = result.desc
            if result.rejected or desc is None or result.kind != fm.KIND_GATHER:
                f.write(f"job {k} {result.desc_addr:012x} 000000000000 0 0 0 0 0 0 0\n")
                continue
            esize = 2 if desc.out_bf16 else 4
            elems = fm.output_elements(desc.features, desc.dim, desc.dense_first)
            f.write(f"job {k} {result.desc_addr:012x} {desc.out_addr:012x} {result.out_pitch} {desc.batch} "
                    f"{esize} {elems} {desc.features} {desc.dim} {int(desc.dense_first)}\n")

        # Directed-case knobs
        if "table_prefetch" in case.get("checks", []):
            for k, info in enumerate(builder.jobs):
                f.write(f"tarray {k} {info['table_addr']:012x}\n")
                for low, high in builder.row_spans(info):
                    f.write(f"rows {k} {low:012x} {high:012x}\n")
        for job, after, cycles in builder.b_holds:
            f.write(f"b_hold {job} {after} {cycles}\n")
        for k, (inject, _) in sorted(builder.flips.items()):
            f.write(f"ecc {k} {inject:05x} {results[k].ecc_corrected} {results[k].ecc_uncorrected}\n")
        for k in sorted(builder.hot_injects):
            # The last field says whether the job applied the flip and so cleared ARM
            f.write(f"hot_inject {k} {builder.hot_injects[k]:06x} {int(builder.inject_applied[k])}\n")
        for k in sorted(builder.patches):
            f.write(f"patch {k}\n")
        f.write("hot_regs " + " ".join(str(v) for v in builder.engine.hot.registers()) + "\n")
        for k in sorted(builder.grad_injects):
            f.write(f"grad_inject {k} {builder.grad_injects[k]:06x} {int(builder.grad_inject_applied[k])}\n")
        for k, result in enumerate(results):
            if result.kind == fm.KIND_BACKWARD and not result.rejected:
                f.write(f"grad_job {k} {result.desc.mode} {int(result.desc.dense_bf16)} {result.grad_closes['set']} "
                        f"{result.grad_closes['words']} {result.grad_close_hits}\n")
        grad_regs = builder.engine.grad.registers() + [builder.engine.hot.counts["updated"]]
        f.write("grad_regs " + " ".join(str(v) for v in grad_regs) + "\n")
        f.write("grad_limits {} {} {}\n".format(*grad_limits(case, results)))
        if "grad_b_delay" in case:
            f.write(f"grad_b_delay {parse_int(case['grad_b_delay'])}\n")
        if "reset_at" in case:
            f.write(f"reset_at {case['reset_at']['kind']} {parse_int(case['reset_at']['count'])}\n")
        for name in case.get("checks", []):
            if name not in CHECKS:
                raise CaseError(f"unknown check {name}")
            f.write(f"check {name}\n")
        if "reset" in case:
            reset = case["reset"]
            f.write(f"reset {parse_int(reset.get('rd_outstanding', 1))} {parse_int(reset.get('wr_outstanding', 0))}\n")
        if "stray" in case:
            stray = case["stray"]
            f.write(f"stray {parse_int(stray.get('r', 0))} {parse_int(stray.get('b', 0))}\n")
        f.writelines(clear_counter_lines(builder, results))
        if "measure" in case:
            if case["measure"]["kind"] not in MEASURES:
                raise CaseError(f"unknown measurement {case['measure']['kind']}")
            f.write(measure_line(builder, results, case["measure"]))
        f.write("end\n")

    # Plusargs for checkers bound inside the engine, which cannot read the case
    with open(os.path.join(out_dir, "plusargs.txt"), "w") as f:
        checks = case.get("checks", [])
        plusargs = []
        if "stray" in case or "proto_err" in checks or "stray_reset" in checks:
            plusargs.append("+inject_stray")
        if case.get("reset_mid"):
            plusargs.append("+reset_mid")
        f.write(" ".join(plusargs) + "\n")

    with open(os.path.join(out_dir, "summary.txt"), "w") as f:
        for k, result in enumerate(results):
            c = result.completion
            desc = result.desc
            if desc is None:
                shape = "descriptor unreadable"
            elif result.kind == fm.KIND_BACKWARD:
                shape = (f"backward B {desc.batch} T {desc.tables} D {desc.dim} mode {desc.mode} flags 0x{desc.flags:02x} "
                         f"contributions {result.grad_contrib} merged {result.grad_merged} "
                         f"groups {len(result.grad_groups)} rows {len(result.grad_writes)} "
                         f"cache updates {result.hot_updated}")
            elif result.kind != fm.KIND_GATHER:
                shape = f"{fm.KIND_NAMES[result.kind]} list of {desc.batch} entries"
            else:
                shape = (f"B {desc.batch} F {desc.features} D {desc.dim} mode {desc.mode} flags 0x{desc.flags:02x} "
                         f"hits {len(result.hot_hits)} bursts {len(result.row_bursts)}")
            f.write(f"job {k} tag 0x{c.tag:08x} {shape} errors 0x{c.errors:02x} first {c.code} "
                    f"poisoned {c.poisoned}\n")


def clear_counter_lines(builder, results):
    """One line per counter of a clear sweep, with the model's total over the case or -1 where
    the total depends on timing. Every run of the sweep arms the case's flips before one doorbell
    for all jobs, which gives the model's result only when each flip goes to the first job that
    can apply it."""
    case = builder.case
    names = case.get("clear_counters", [])
    if not names:
        return []
    unknown = [name for name in names if name not in CLEAR_COUNTERS]
    if unknown:
        raise CaseError(f"no counter that a write clears is named {', '.join(unknown)}")
    if builder.patches or case.get("reset_mid") or "reset" in case or "reset_at" in case or "stray" in case:
        raise CaseError("a clear sweep takes no patches, resets in mid-traffic or stray responses")
    if builder.ring_size <= len(results):
        raise CaseError("a clear sweep rings every job at once, so the ring needs a free slot beyond them")
    if len(results) > 16:
        raise CaseError("a clear sweep collects its completions only at the end, so it takes at most 16 jobs")
    kinds = [result.kind for result in results]
    firsts = {"ecc": fm.KIND_GATHER, "hot": fm.KIND_PIN, "grad": fm.KIND_BACKWARD}
    for name, numbers in (("ecc", builder.flips), ("hot", builder.hot_injects), ("grad", builder.grad_injects)):
        for number in numbers:
            if kinds.index(firsts[name]) != number:
                raise CaseError(f"the {name} flip of job {number} is not on the first job that can apply it")
    hot = dict(zip(HOT_REGISTERS, builder.engine.hot.registers()))
    grad = dict(zip(GRAD_REGISTERS, builder.engine.grad.registers() + [builder.engine.hot.counts["updated"]]))
    totals = {
        "ECC_CORRECTED": sum(result.ecc_corrected for result in results),
        "ECC_UNCORRECTED": sum(result.ecc_uncorrected for result in results),
        "HOT_LOOKUPS": hot["lookups"], "HOT_HITS": hot["hits"], "HOT_ECC_CORRECTED": hot["corrected"],
        "HOT_ECC_UNCORR": hot["uncorrected"], "HOT_TAG_PARITY": hot["parity"],
        "GRAD_CONTRIB": grad["contrib"], "GRAD_MERGED": grad["merged"], "GRAD_ROWS": grad["rows"],
        "GRAD_GROUPS": grad["groups"], "GRAD_ECC_CORR": grad["corrected"], "GRAD_ECC_UNCORR": grad["uncorrected"],
        "HOT_UPDATED": grad["hot_updated"],
    }
    lines = []
    for name in names:
        total = totals.get(name, -1)
        if total == 0:
            raise CaseError(f"{name} stays zero in the case, so no clear can race an increment")
        lines.append(f"clear_counter {CLEAR_COUNTERS[name]:03x} {total} {name}\n")
    return lines


def grad_limits(case, results):
    """Most stall cycles, and least and most hold cycles, or -1 for no bound. Lookups wait only
    for a word being added, and a row read waits only for a row of an earlier group of its job."""
    backward = [r for r in results if r.kind == fm.KIND_BACKWARD and not r.rejected]
    stall_max = -1 if any(r.grad_merged for r in backward) else 0
    repeated = False
    for result in backward:
        seen = {}
        for group in result.grad_groups:
            for entry in group.entries:
                seen[entry.addr] = seen.get(entry.addr, 0) + 1
        repeated |= any(count > 1 for count in seen.values())
    hold_min = parse_int(case.get("expect_grad_holds_min", 0))
    if hold_min and not repeated:
        raise CaseError("the case asks for held row reads, but no row of a backward job is in two groups")
    return stall_max, hold_min, -1 if repeated else 0


def write_grad_outputs(out_dir, builder, results):
    """Row writes of every backward job in order, the final value of every beat they write, and
    the writes each read of such a beat must follow."""
    with open(os.path.join(out_dir, "grad_writes.txt"), "w") as f:
        for number, result in enumerate(results):
            for row, write in enumerate(result.grad_writes):
                for k in range(0, len(write.data), fm.BEAT_BYTES):
                    f.write(f"{number} {row} {write.addr + k:012x} {beat_hex(write.data[k:k + fm.BEAT_BYTES])}\n")
    with open(os.path.join(out_dir, "grad_image.hex"), "w") as f:
        for beat in sorted(builder.grad_final):
            number, data = builder.grad_final[beat]
            f.write(f"{number} {beat:012x} {beat_hex(data)}\n")

    with open(os.path.join(out_dir, "grad_reads.txt"), "w") as f:
        for number, beat, count in builder.grad_read_lines:
            f.write(f"{number} {beat:012x} {count}\n")


def grad_read_order(builder, results):
    """Writes of its beat that every read of a written beat must follow, in program order.
    Reads of one gather job all follow the same writes, so their order among themselves does
    not matter."""
    events = []
    for number, result in enumerate(results):
        if result.rejected:
            continue
        if result.kind == fm.KIND_GATHER:
            events += [(number, "read", addr, beats, False) for addr, beats in result.row_bursts]
        elif result.kind == fm.KIND_BACKWARD:
            events += [(number,) + event for event in result.grad_events]
    written = set(builder.grad_final)
    done = {}
    unchecked = set()
    lines = []
    for number, what, addr, beats, *optional in events:
        for beat in range(addr, addr + beats * fm.BEAT_BYTES, fm.BEAT_BYTES):
            if what == "write":
                done[beat] = done.get(beat, 0) + 1
            elif beat in written:
                # A read that may be left out would shift the count of every later read of its beat
                if optional[0]:
                    unchecked.add(beat)
                lines.append((number, beat, done.get(beat, 0)))
    builder.grad_unchecked = unchecked
    builder.grad_read_lines = [line for line in lines if line[1] not in unchecked]


def run_case(case, build, seed, build_name="default"):
    """Lay out a case in memory and run the model over its ring."""
    builder = CaseBuilder(case, build, seed)
    builder.build_name = build_name
    builder.build_case()
    mem = builder.mem

    def run_all():
        # Software writes each descriptor into its slot just before ringing for it, and the
        # testbench writes a job's patches once the job has completed. Backward jobs write
        # memory, so the image is put back afterwards and their final beats kept aside
        initial = {beat: bytes(data) for beat, data in mem.beats.items()}
        engine = fm.Engine(mem, build)
        builder.engine = engine
        builder.patch_lines = []
        builder.inject_applied = {}
        builder.grad_inject_applied = {}
        results = []
        for info, image in zip(builder.jobs, builder.desc_images):
            number = info["number"]
            mem.write(info["desc_addr"], image)
            if number in builder.grad_injects:
                engine.grad.write_inject(builder.grad_injects[number])
            if number in builder.hot_injects:
                engine.hot.write_inject(builder.hot_injects[number])
            flip = builder.flips.get(number, (0, None))[1]
            try:
                results.append(engine.run_job(info["desc_addr"], flip))
            except fm.ModelUndefined as err:
                raise CaseError(f"job {number}: {err}")
            if number in builder.hot_injects:
                builder.inject_applied[number] = not engine.hot.inject & fm.HOT_INJECT_ARM
            if number in builder.grad_injects:
                builder.grad_inject_applied[number] = not engine.grad.inject & fm.GRAD_INJECT_ARM
            for addr, data in builder.patches.get(number, []):
                mem.write(addr, data)
                builder.patch_lines += [(number, beat, bytes(mem.beats[beat])) for beat in beats_of(addr, len(data))]

        # Keep the final beats of the backward writes, then put back the image as it was before
        # the patches and the writes
        builder.grad_final = {}
        for number, result in enumerate(results):
            for write in result.grad_writes:
                for k in range(0, len(write.data), fm.BEAT_BYTES):
                    builder.grad_final[write.addr + k] = number
        builder.grad_final = {beat: (number, bytes(mem.beats[beat])) for beat, number in builder.grad_final.items()}
        mem.beats.clear()
        mem.beats.update({beat: bytearray(data) for beat, data in initial.items()})
        return results

    results = run_all()

    # Write errors need the output layout, so they go in after a first pass
    if builder.pending_write_errors:
        for info, sample, beat, resp in builder.pending_write_errors:
            result = results[info["number"]]
            if result.rejected:
                continue
            addr = result.desc.out_addr + sample * result.out_pitch + beat * fm.BEAT_BYTES
            builder.mem.wr_err[addr] = resp
        results = run_all()
    grad_read_order(builder, results)
    return builder, results


def doorbell_counts(case, seed, jobs):
    """Cumulative job counts at which the testbench rings the doorbell."""
    if case.get("doorbells"):
        return [parse_int(d) for d in case["doorbells"]]
    if jobs > 1:
        rng = np.random.default_rng(seed + 7)
        cut = sorted({int(x) for x in rng.integers(1, jobs, int(rng.integers(0, 3)))})
        return cut + [jobs]
    return [jobs]


def generate(case, build, seed, out_dir, build_name="default"):
    builder, results = run_case(case, build, seed, build_name)
    check_expectations(builder, results)
    timing = dict(DEFAULT_TIMING)
    timing.update(case.get("timing", {}))
    doorbells = doorbell_counts(case, seed, len(results))
    if doorbells != sorted(doorbells) or doorbells[-1] != len(results):
        raise CaseError("doorbells must be rising job counts ending at the number of jobs")

    # An injection is written before the doorbell of its job, and a patch before the doorbell
    # after its job, each with every earlier job completed
    cuts = {k for k in builder.hot_injects if k > 0}
    cuts |= {k + 1 for k in builder.patches if k + 1 < len(results)}
    if case.get("doorbells") and not cuts <= set(doorbells):
        raise CaseError(f"the doorbells must ring separately at job counts {sorted(cuts)}")
    doorbells = sorted(set(doorbells) | cuts)
    if builder.patches and (case.get("reset_mid") or "reset" in case):
        raise CaseError("a case that resets in mid-traffic runs again on patched memory, so it takes no patches")
    write_outputs(out_dir, builder, results, timing, doorbells)
    return builder, results


BUILD_FIELDS = ("num_rd_ports", "ids_per_port", "array_n", "d_max", "f_max", "hot_sets", "hot_ways", "hot_beats")


def build_from_args(args):
    build = fm.BUILDS[args.build]
    overrides = {k: getattr(args, k) for k in BUILD_FIELDS
                 if getattr(args, k) is not None}
    if overrides:
        build = fm.Build(**{**build.__dict__, **overrides})
    return build


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the memory image and expected results of a test case")
    parser.add_argument("--case", help="directed case description (JSON)")
    parser.add_argument("--random", type=int, metavar="SEED", help="random jobs from a seed")
    parser.add_argument("--jobs", type=int, default=6, help="jobs in a random case")
    parser.add_argument("--budget-beats", type=int, default=12000, help="row beats gathered in a random case")
    parser.add_argument("--scenarios", action="store_true",
                        help="let a random case also wrap the ring, set STOP, fill the completion queue, "
                             "inject stray responses and flip scratchpad bits")
    parser.add_argument("--backward", action="store_true", help="put backward jobs among the jobs of a random case")
    parser.add_argument("--build", choices=sorted(fm.BUILDS), default="default")
    # Take build overrides from FSH_GEN_IDS_PER_PORT and the like, so that the make targets that call the
    # generator can run a build whose parameters differ from the named one
    for name in BUILD_FIELDS:
        parser.add_argument("--" + name.replace("_", "-"), dest=name, type=int,
                            default=os.environ.get("FSH_GEN_" + name.upper()))
    parser.add_argument("--seed", type=int, help="seed for the values of a directed case")
    parser.add_argument("--out", required=True, help="build folder of the case")
    args = parser.parse_args(argv)
    build = build_from_args(args)

    if args.case:
        with open(args.case) as f:
            case = json.load(f)
        seed = args.seed if args.seed is not None else parse_int(case.get("seed", 1))
        builds = case.get("builds", sorted(fm.BUILDS))
        if args.build not in builds:
            print(f"gen: FAIL {args.case} is written for the {', '.join(builds)} build, not {args.build}")
            sys.exit(1)
    elif args.random is not None:
        seed = args.random
        case = random_case(seed, build, args.jobs, args.budget_beats, args.scenarios, args.backward)
    else:
        parser.error("give --case or --random")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "case.json"), "w") as f:
        json.dump(case, f, indent=1)
    print(f"gen: {case.get('description', args.case)}, build {build}")
    if args.random is not None and args.scenarios:
        print(f"gen: scenarios: {scenario_summary(case)}")
    try:
        with np.errstate(over="ignore", invalid="ignore"):
            builder, results = generate(case, build, seed, args.out, args.build)
    except CaseError as err:
        print(f"gen: FAIL {err}")
        sys.exit(1)
    beats = sum(len(r.output_beats()) for r in results)
    rows = sum(len(bag.indices) for r in results for sample in r.bags for bag in sample[1:])
    print(f"gen: {len(results)} jobs, {rows} rows gathered, {len(builder.mem.beats)} memory beats, "
          f"{beats} output beats, {len(builder.mem.rd_err)} read errors, {len(builder.mem.wr_err)} write errors, "
          f"{len(builder.rd_delay)} delayed beats")
    backward = [r for r in results if r.kind == fm.KIND_BACKWARD]
    if backward:
        print(f"gen: {len(backward)} backward jobs, {sum(r.grad_contrib for r in backward)} contributions, "
              f"{sum(len(r.grad_groups) for r in backward)} groups, {sum(len(r.grad_writes) for r in backward)} rows "
              f"written, {sum(r.hot_updated for r in backward)} cache updates, "
              f"{len(builder.grad_unchecked)} beats without a read order check")
    hot_jobs = sum(r.kind not in (fm.KIND_GATHER, fm.KIND_BACKWARD) for r in results)
    hits = sum(len(r.hot_hits) for r in results)
    bursts = sum(len(r.row_bursts) for r in results)
    print(f"gen: {hot_jobs} pin and unpin jobs, {hits} cache hits, {bursts} row bursts, "
          f"cache registers {' '.join(str(v) for v in builder.engine.hot.registers())}")


# Importing the model takes most of the CPU time of a small case, so one process can generate a
# list of cases. Each line holds the arguments of one case, and the case writes its output to
# gen.log and its exit code to gen.rc in its own --out folder.
def run_batch(path):
    with open(path) as f:
        lines = [shlex.split(line) for line in f if line.strip()]
    failed = 0
    for argv in lines:
        if "--out" not in argv or argv.index("--out") + 1 >= len(argv):
            print(f"gen: FAIL batch line without --out: {shlex.join(argv)}")
            failed += 1
            continue
        out = argv[argv.index("--out") + 1]
        os.makedirs(out, exist_ok=True)
        code = 0
        with open(os.path.join(out, "gen.log"), "w") as log, \
                contextlib.redirect_stdout(log), contextlib.redirect_stderr(log):
            try:
                main(argv)
            except SystemExit as stop:
                code = 0 if stop.code is None else stop.code if isinstance(stop.code, int) else 1
            except Exception:
                traceback.print_exc()
                code = 1
        with open(os.path.join(out, "gen.rc"), "w") as f:
            f.write(f"{code}\n")
        print(f"gen: {out}: {'done' if code == 0 else f'FAILED, exit {code}'}")
        failed += code != 0
    print(f"gen: {len(lines)} cases, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) == 3 and sys.argv[1] == "--batch":
        sys.exit(run_batch(sys.argv[2]))
    main()
