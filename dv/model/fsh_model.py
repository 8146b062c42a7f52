# Feshie-EMB reference model

from dataclasses import dataclass, field
from fractions import Fraction

import ml_dtypes
import numpy as np

BEAT_BYTES = 64
DESC_BYTES = 64
TABLE_ENTRY_BYTES = 64
DESC_RESERVED = [(0x0A, 0x10), (0x28, 0x40)]
DESC_KIND = 0x0A
TABLE_RESERVED = [(0x0D, 0x0E), (0x28, 0x40)]
ADDR_LIMIT = 1 << 48
CHUNK_ELEMENTS = 64
OFFSET_LIMIT = 1 << 32

FP32_QNAN = 0x7FC00000
BF16_QNAN = 0x7FC0

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

FMT_FP32 = 0
FMT_FP16 = 1
FMT_BF16 = 2
FMT_INT8 = 3
FMT_INT4 = 4
FMT_FP8_E4M3 = 5
FMT_FP8_E5M2 = 6
FORMAT_NAMES = {"fp32": FMT_FP32, "fp16": FMT_FP16, "bf16": FMT_BF16, "int8": FMT_INT8, "int4": FMT_INT4,
                "fp8_e4m3": FMT_FP8_E4M3, "fp8_e5m2": FMT_FP8_E5M2}

MODE_SUM = 0
MODE_MEAN = 1
MODE_WSUM = 2
MODE_NAMES = {"sum": MODE_SUM, "mean": MODE_MEAN, "wsum": MODE_WSUM}

FLAG_IDX64 = 1 << 2
FLAG_OUT_BF16 = 1 << 3
FLAG_DENSE_FIRST = 1 << 4
FLAG_DENSE_BF16 = 1 << 5
FLAG_HOT = 1 << 6

KIND_GATHER = 0
KIND_PIN = 1
KIND_UNPIN = 2
KIND_UNPIN_ALL = 3
KIND_BACKWARD = 4
KIND_NAMES = {KIND_GATHER: "gather", KIND_PIN: "pin", KIND_UNPIN: "unpin", KIND_UNPIN_ALL: "unpin_all",
              KIND_BACKWARD: "backward"}

ERR_DESC = 1
ERR_DESC_INVALID = 2
ERR_OFFSET = 3
ERR_IDX_RANGE = 4
ERR_RD = 5
ERR_ECC_UE = 6
ERR_WR = 7
ERR_HOT_FULL = 8
ERR_NAMES = {
    ERR_DESC: "DESC_ERR",
    ERR_DESC_INVALID: "DESC_INVALID",
    ERR_OFFSET: "OFFSET_ERR",
    ERR_IDX_RANGE: "IDX_RANGE",
    ERR_RD: "RD_ERR",
    ERR_ECC_UE: "ECC_UE",
    ERR_WR: "WR_ERR",
    ERR_HOT_FULL: "HOT_FULL",
}


@dataclass(frozen=True)
class Build:
    num_rd_ports: int = 2
    ids_per_port: int = 64
    array_n: int = 16
    d_max: int = 256
    f_max: int = 64
    hot_sets: int = 256
    hot_ways: int = 4
    hot_beats: int = 1024
    grad_words: int = 128
    grad_sets: int = 64
    grad_ways: int = 4

    @property
    def latency_k(self):
        """Interaction latency constant K of the array size."""
        return LATENCY_K[self.array_n]

    @property
    def build2(self):
        return self.hot_sets | (self.hot_ways << 12) | (self.hot_beats << 16)

    @property
    def build3(self):
        return self.grad_words | (self.grad_sets << 16) | (self.grad_ways << 24)


LATENCY_K = {16: 42, 8: 34, 2: 28}

BUILDS = {
    "default": Build(),
    "small": Build(num_rd_ports=1, ids_per_port=64, array_n=8, d_max=64, f_max=16,
                   hot_sets=128, hot_ways=4, hot_beats=512, grad_words=64, grad_sets=32, grad_ways=4),
    "mid": Build(num_rd_ports=2, ids_per_port=16, array_n=8, d_max=128, f_max=40,
                 hot_sets=64, hot_ways=2, hot_beats=256, grad_words=32, grad_sets=8, grad_ways=2),
}


def round_up(value, step):
    return (value + step - 1) // step * step


# Bit-level conversions

def f32_bits(values):
    return np.ascontiguousarray(values, dtype=np.float32).view(np.uint32)


def bits_f32(bits):
    return np.ascontiguousarray(bits, dtype=np.uint32).view(np.float32)


def canonical_f32(values):
    out = np.array(values, dtype=np.float32, copy=True)
    out[np.isnan(out)] = bits_f32(np.uint32(FP32_QNAN))
    return out


def f32_to_bf16_bits(values):
    """Round FP32 to BF16 by round-to-nearest-even, NaN becomes canonical."""
    values = np.asarray(values, dtype=np.float32)
    rounded = values.astype(ml_dtypes.bfloat16).view(np.uint16).copy()
    rounded[np.isnan(values)] = BF16_QNAN
    return rounded


def bf16_bits_to_f32(bits):
    wide = np.asarray(bits, dtype=np.uint32) << 16
    return bits_f32(wide)


def round_to_bf16(values):
    """FP32 values rounded to BF16 and widened back, canonical NaN."""
    return bf16_bits_to_f32(f32_to_bf16_bits(values))


def fraction_to_f32(value):
    """Correctly rounded FP32 of an exact positive rational, normal range only."""
    value = Fraction(value)
    if value <= 0:
        raise ValueError("positive value expected")
    num, den = value.numerator, value.denominator

    # Find the exponent e with 2^e <= value < 2^(e+1)
    exp = num.bit_length() - den.bit_length()
    if Fraction(num, den) < Fraction(2) ** exp:
        exp -= 1

    # Scale to a 24-bit significand and round to nearest even
    shift = 23 - exp
    if shift >= 0:
        scaled_num, scaled_den = num << shift, den
    else:
        scaled_num, scaled_den = num, den << -shift
    quotient, remainder = divmod(scaled_num, scaled_den)
    if 2 * remainder > scaled_den or (2 * remainder == scaled_den and quotient & 1):
        quotient += 1
    if quotient == 1 << 24:
        quotient >>= 1
        exp += 1
    if not -126 <= exp <= 127:
        raise ValueError("value outside the FP32 normal range")
    bits = ((exp + 127) << 23) | (quotient & 0x7FFFFF)
    return np.uint32(bits).view(np.float32)


def reciprocal(length):
    """r = fp32(1/L), correctly rounded."""
    return fraction_to_f32(Fraction(1, length))


def pair_position(i, j, features):
    return i * features - i * (i + 1) // 2 + (j - i - 1)


def codeword_reads(features, feature, array_n):
    """Reads of one scratchpad codeword of a feature, one for every tile in its block row or
    column, less the skipped last tile."""
    blocks = -(-features // array_n)
    block = feature // array_n
    if features % array_n == 1 and block == blocks - 1:
        return blocks - 1
    return blocks


def row_bytes(fmt, dim):
    return {
        FMT_FP32: 4 * dim,
        FMT_FP16: 2 * dim,
        FMT_BF16: 2 * dim,
        FMT_INT8: dim + 8,
        FMT_INT4: dim // 2 + 8,
        FMT_FP8_E4M3: dim,
        FMT_FP8_E5M2: dim,
    }[fmt]


def row_pitch(fmt, dim):
    return round_up(row_bytes(fmt, dim), 16)


def output_elements(features, dim, dense_first):
    pairs = features * (features - 1) // 2
    return pairs + (dim if dense_first else 0)


def output_pitch(features, dim, dense_first, out_bf16):
    return round_up(output_elements(features, dim, dense_first) * (2 if out_bf16 else 4), BEAT_BYTES)


# Memory image

class Memory:
    """Sparse beat memory with per-beat read and write error responses. rd_delay holds the
    cycles a read of a beat is held back, which only orders the beats of a pinned row."""

    def __init__(self):
        self.beats = {}
        self.rd_err = {}
        self.wr_err = {}
        self.rd_delay = {}

    def write(self, addr, data):
        data = bytes(data)
        pos = 0
        while pos < len(data):
            beat = (addr + pos) & ~(BEAT_BYTES - 1)
            offset = (addr + pos) - beat
            take = min(BEAT_BYTES - offset, len(data) - pos)
            line = self.beats.setdefault(beat, bytearray(BEAT_BYTES))
            line[offset:offset + take] = data[pos:pos + take]
            pos += take

    def map_region(self, addr, size, rng=None):
        """Make every beat of a region readable, filled with random bytes."""
        first = addr & ~(BEAT_BYTES - 1)
        for beat in range(first, addr + size, BEAT_BYTES):
            if beat not in self.beats:
                fill = rng.integers(0, 256, BEAT_BYTES, dtype=np.uint8).tobytes() if rng is not None else bytes(BEAT_BYTES)
                self.beats[beat] = bytearray(fill)

    def read(self, addr, size):
        """Bytes of a read and whether any beat it touches returned an error."""
        out = bytearray(size)
        failed = False
        pos = 0
        while pos < size:
            beat = (addr + pos) & ~(BEAT_BYTES - 1)
            offset = (addr + pos) - beat
            take = min(BEAT_BYTES - offset, size - pos)
            if beat in self.rd_err:
                failed = True
            elif beat in self.beats:
                out[pos:pos + take] = self.beats[beat][offset:offset + take]
            else:
                raise KeyError(f"read of unmapped beat 0x{beat:012x}")
            pos += take
        return bytes(out), failed

    def read_items(self, addr, count, width):
        """Little-endian items and a per-item failed flag."""
        data, _ = self.read(addr, count * width)
        values = [int.from_bytes(data[k * width:(k + 1) * width], "little") for k in range(count)]
        failed = [((addr + k * width) & ~(BEAT_BYTES - 1)) in self.rd_err for k in range(count)]
        return values, failed


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


# Descriptors

@dataclass
class TableEntry:
    base: int
    rows: int
    fmt: int
    dim: int
    index_addr: int
    offset_addr: int
    weight_addr: int


@dataclass
class Descriptor:
    tag: int
    batch: int
    tables: int
    flags: int
    dim: int
    dense_addr: int
    out_addr: int
    table_addr: int
    kind: int = KIND_GATHER

    @property
    def mode(self):
        return self.flags & 3

    @property
    def idx64(self):
        return bool(self.flags & FLAG_IDX64)

    @property
    def out_bf16(self):
        return bool(self.flags & FLAG_OUT_BF16)

    @property
    def dense_first(self):
        return bool(self.flags & FLAG_DENSE_FIRST)

    @property
    def dense_bf16(self):
        return bool(self.flags & FLAG_DENSE_BF16)

    @property
    def features(self):
        return self.tables + 1

    @property
    def hot_lookup(self):
        return bool(self.flags & FLAG_HOT)


def pack_descriptor(desc):
    out = bytearray(DESC_BYTES)
    out[0x00:0x04] = desc.tag.to_bytes(4, "little")
    out[0x04:0x06] = desc.batch.to_bytes(2, "little")
    out[0x06] = desc.tables
    out[0x07] = desc.flags
    out[0x08:0x0A] = desc.dim.to_bytes(2, "little")
    out[DESC_KIND] = desc.kind
    out[0x10:0x18] = desc.dense_addr.to_bytes(8, "little")
    out[0x18:0x20] = desc.out_addr.to_bytes(8, "little")
    out[0x20:0x28] = desc.table_addr.to_bytes(8, "little")
    return bytes(out)


def unpack_descriptor(data):
    return Descriptor(
        tag=int.from_bytes(data[0x00:0x04], "little"),
        batch=int.from_bytes(data[0x04:0x06], "little"),
        tables=data[0x06],
        flags=data[0x07],
        dim=int.from_bytes(data[0x08:0x0A], "little"),
        dense_addr=int.from_bytes(data[0x10:0x18], "little"),
        out_addr=int.from_bytes(data[0x18:0x20], "little"),
        table_addr=int.from_bytes(data[0x20:0x28], "little"),
        kind=data[DESC_KIND],
    )


def pack_table_entry(entry):
    out = bytearray(TABLE_ENTRY_BYTES)
    out[0x00:0x08] = entry.base.to_bytes(8, "little")
    out[0x08:0x0C] = entry.rows.to_bytes(4, "little")
    out[0x0C] = entry.fmt
    out[0x0E:0x10] = entry.dim.to_bytes(2, "little")
    out[0x10:0x18] = entry.index_addr.to_bytes(8, "little")
    out[0x18:0x20] = entry.offset_addr.to_bytes(8, "little")
    out[0x20:0x28] = entry.weight_addr.to_bytes(8, "little")
    return bytes(out)


def unpack_table_entry(data):
    return TableEntry(
        base=int.from_bytes(data[0x00:0x08], "little"),
        rows=int.from_bytes(data[0x08:0x0C], "little"),
        fmt=data[0x0C],
        dim=int.from_bytes(data[0x0E:0x10], "little"),
        index_addr=int.from_bytes(data[0x10:0x18], "little"),
        offset_addr=int.from_bytes(data[0x18:0x20], "little"),
        weight_addr=int.from_bytes(data[0x20:0x28], "little"),
    )


def bad_address(addr):
    return addr % BEAT_BYTES != 0 or addr >= ADDR_LIMIT


def descriptor_valid(desc, build, check_out=True):
    if desc.batch == 0:
        return False
    if desc.tables == 0 or desc.tables > build.f_max - 1:
        return False
    if desc.dim % 16 != 0 or not 16 <= desc.dim <= build.d_max:
        return False
    if desc.mode == 3 or desc.flags & 0x80:
        return False
    addrs = (desc.dense_addr, desc.out_addr, desc.table_addr) if check_out else (desc.dense_addr, desc.table_addr)
    return not any(bad_address(a) for a in addrs)


def table_valid(entry, desc):
    if entry.fmt > FMT_FP8_E5M2 or entry.dim != desc.dim:
        return False
    addrs = [entry.base, entry.index_addr, entry.offset_addr]
    if desc.mode == MODE_WSUM:
        addrs.append(entry.weight_addr)
    return not any(bad_address(a) for a in addrs)


# Row decoding

FP8_TYPES = {FMT_FP8_E4M3: ml_dtypes.float8_e4m3fn, FMT_FP8_E5M2: ml_dtypes.float8_e5m2}


def decode_fp8(codes, fmt):
    """FP8 codes widened exactly to FP32, canonical NaN. ml-dtypes keeps the sign of an FP8 NaN
    (0xFFC00000 for a negative one), so every NaN is replaced."""
    codes = np.ascontiguousarray(codes, dtype=np.uint8)
    return canonical_f32(codes.view(FP8_TYPES[fmt]).astype(np.float32))


def decode_row(data, fmt, dim):
    """Row bytes to FP32 values v, canonical NaN."""
    if fmt == FMT_FP32:
        return canonical_f32(np.frombuffer(data[:4 * dim], dtype="<f4"))
    if fmt == FMT_FP16:
        return canonical_f32(np.frombuffer(data[:2 * dim], dtype="<f2").astype(np.float32))
    if fmt == FMT_BF16:
        return canonical_f32(bf16_bits_to_f32(np.frombuffer(data[:2 * dim], dtype="<u2")))
    if fmt in FP8_TYPES:
        return decode_fp8(np.frombuffer(data[:dim], dtype=np.uint8), fmt)
    if fmt == FMT_INT8:
        quant = np.frombuffer(data[:dim], dtype=np.uint8)
        tail = data[dim:dim + 8]
    else:
        packed = np.frombuffer(data[:dim // 2], dtype=np.uint8)
        quant = np.empty(dim, dtype=np.uint8)
        quant[0::2] = packed & 0xF
        quant[1::2] = packed >> 4
        tail = data[dim // 2:dim // 2 + 8]
    scale, bias = np.frombuffer(tail, dtype="<f4")
    scaled = canonical_f32(np.float32(scale) * quant.astype(np.float32))
    return canonical_f32(scaled + np.float32(bias))


# Pinned hot-row cache

HOT_LIST_ENTRY_BYTES = 16
HOT_ADDR_BITS = 44
HOT_TAG_BITS = 62
HOT_PARITY_BIT = 61
HOT_CODEWORDS = BEAT_BYTES // 8
CODEWORD_BITS = 72
COUNTER_MAX = (1 << 32) - 1

HOT_TARGET_DATA = 0
HOT_TARGET_SIDE = 1
HOT_TARGET_TAG = 2
HOT_TARGET_NAMES = {"data": HOT_TARGET_DATA, "side": HOT_TARGET_SIDE, "tag": HOT_TARGET_TAG, "reserved": 3}
HOT_INJECT_ARM = 1 << 16
HOT_INJECT_TWO = 1 << 17

# Way states. A taken way is being filled, or failed in the running pin job
WAY_FREE = 0
WAY_TAKEN = 1
WAY_VALID = 2


class ModelUndefined(Exception):
    """The specification gives no single outcome for what was asked."""


def hot_set(addr, sets):
    """Set of a row: XOR of the slices of address bits 47:4, log2(sets) bits each."""
    width = sets.bit_length() - 1
    folded = 0
    bits = (addr >> 4) & ((1 << HOT_ADDR_BITS) - 1)
    while bits:
        folded ^= bits & (sets - 1)
        bits >>= width
    return folded


def parity(value):
    return bin(value).count("1") & 1


def pack_hot_tag(addr, fmt, dim, beat):
    bits = (addr >> 4) | (fmt << 44) | ((dim // 16 - 1) << 47) | (beat << 51)
    return bits | (parity(bits) << HOT_PARITY_BIT)


def unpack_hot_tag(bits):
    """(address, format, D, first beat) of a tag entry."""
    addr = (bits & ((1 << HOT_ADDR_BITS) - 1)) << 4
    return addr, (bits >> 44) & 7, (((bits >> 47) & 15) + 1) * 16, (bits >> 51) & 0x3FF


def hot_tag_good(bits):
    return parity(bits & ((1 << HOT_TAG_BITS) - 1)) == 0


def row_span(addr, fmt, dim):
    """First beat address and beat count of a row."""
    first = addr & ~(BEAT_BYTES - 1)
    return first, -(-(addr - first + row_bytes(fmt, dim)) // BEAT_BYTES)


def row_bursts(addr, size):
    """Row bursts of a read as (beat address, beats), split at a 4 KB boundary."""
    first = addr & ~(BEAT_BYTES - 1)
    end = round_up(addr + size, BEAT_BYTES)
    page_end = (first | 0xFFF) + 1
    if end > page_end:
        return [(first, (page_end - first) // BEAT_BYTES), (page_end, (end - page_end) // BEAT_BYTES)]
    return [(first, (end - first) // BEAT_BYTES)]


def pin_bursts(first, beats):
    """Row reads of a pin job as (first row beat, beats): at most 16 beats, never across 4 KB."""
    bursts = []
    k = 0
    while k < beats:
        addr = first + k * BEAT_BYTES
        take = min(16, beats - k, ((addr | 0xFFF) + 1 - addr) // BEAT_BYTES)
        bursts.append((k, take))
        k += take
    return bursts


def element_bytes(fmt, dim):
    """Bytes of a row that hold its elements, scale and bias left out."""
    size = row_bytes(fmt, dim)
    return size - 8 if fmt in (FMT_INT8, FMT_INT4) else size


def inject_mask(value, width):
    """Bits that a HOT_INJECT value flips in an item of the given width."""
    bits = [value & 0x7F]
    if value & HOT_INJECT_TWO:
        bits.append((value >> 8) & 0x7F)
    mask = 0
    for bit in bits:
        if bit < width:
            mask |= 1 << bit
    return mask


@dataclass
class HotWay:
    state: int = WAY_FREE
    tag: int = 0
    side_flip: int = 0
    failed: bool = False


@dataclass
class HotHit:
    data: bytes
    corrected: int = 0
    uncorrected: int = 0
    side_ue: bool = False

    @property
    def ue(self):
        return self.uncorrected > 0


class HotCache:
    """Entries, data store and counters of the hot-row cache."""

    COUNTERS = ("lookups", "hits", "corrected", "uncorrected", "parity", "updated")

    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        build = self.build
        self.ways = [[HotWay() for _ in range(build.hot_ways)] for _ in range(build.hot_sets)]
        self.data = {}
        self.data_flip = {}
        self.fill = 0
        self.inject = 0
        self.counts = {name: 0 for name in self.COUNTERS}

    def count(self, name, step=1):
        self.counts[name] = min(COUNTER_MAX, self.counts[name] + step)

    @property
    def entries(self):
        return sum(way.state == WAY_VALID for ways in self.ways for way in ways)

    def registers(self):
        """HOT_LOOKUPS, HOT_HITS, HOT_ENTRIES, HOT_FILL, HOT_ECC_CORRECTED, HOT_ECC_UNCORR and
        HOT_TAG_PARITY."""
        c = self.counts
        return [c["lookups"], c["hits"], self.entries, self.fill, c["corrected"], c["uncorrected"], c["parity"]]

    def write_inject(self, value):
        self.inject = value

    def take_flip(self, target, width):
        """Flip mask for the next item of a target, which disarms the injection."""
        value = self.inject
        if not value & HOT_INJECT_ARM or (value >> 18) & 3 != target:
            return 0
        self.inject = value & ~HOT_INJECT_ARM
        return inject_mask(value, width)

    # Lookups of gather jobs

    def lookup(self, addr, fmt, dim):
        """Hit of a looked-up row request, or None for a miss."""
        self.count("lookups")
        ways = self.ways[hot_set(addr, self.build.hot_sets)]
        bad_parity = False
        matches = []
        for way in ways:
            if way.state != WAY_VALID:
                continue
            if not hot_tag_good(way.tag):
                bad_parity = True
                continue
            if unpack_hot_tag(way.tag)[:3] == (addr & ~0xF, fmt, dim):
                matches.append(way)
        if bad_parity:
            self.count("parity")
        if len(matches) > 1:
            raise ModelUndefined(f"row 0x{addr:012x} matches {len(matches)} ways")
        if not matches:
            return None
        self.count("hits")
        way = matches[0]
        beat = unpack_hot_tag(way.tag)[3]

        # Scale and bias codeword, read first on every quantized hit
        hit = HotHit(data=b"")
        if fmt in (FMT_INT8, FMT_INT4):
            flips = bin(way.side_flip).count("1")
            if flips == 1:
                hit.corrected += 1
            elif flips >= 2:
                hit.uncorrected += 1
                hit.side_ue = True
                self.count("uncorrected")
                return hit

        # Data beats of the copy, checking each codeword that holds elements once
        offset = addr & (BEAT_BYTES - 1)
        _, beats = row_span(addr, fmt, dim)
        span = (offset, offset + element_bytes(fmt, dim))
        data = bytearray()
        for k in range(beats):
            if beat + k not in self.data:
                raise ModelUndefined(f"row 0x{addr:012x} hits data-store beat {beat + k}, which was never written")
            data += self.data[beat + k]
            for word in range(HOT_CODEWORDS):
                low = k * BEAT_BYTES + 8 * word
                if low + 8 <= span[0] or low >= span[1]:
                    continue
                flips = bin(self.data_flip.get((beat + k, word), 0)).count("1")
                if flips == 1:
                    hit.corrected += 1
                elif flips >= 2:
                    hit.uncorrected += 1
        self.count("corrected", hit.corrected)
        self.count("uncorrected", hit.uncorrected)
        hit.data = bytes(data[offset:offset + row_bytes(fmt, dim)])
        return hit

    # Pin and unpin jobs

    def find(self, set_ways, addr, fmt, dim, states):
        return [way for way in set_ways if way.state in states and unpack_hot_tag(way.tag)[:3] == (addr, fmt, dim)]

    def pin(self, mem, addr, fmt, dim):
        """One valid pin entry: its error code, 0 when pinned, or None for a duplicate."""
        set_ways = self.ways[hot_set(addr, self.build.hot_sets)]
        if self.find(set_ways, addr, fmt, dim, (WAY_VALID, WAY_TAKEN)):
            return None
        free = [way for way in set_ways if way.state == WAY_FREE]
        first, beats = row_span(addr, fmt, dim)
        used = beats + (beats & 1)
        if not free or self.fill + used > self.build.hot_beats:
            return ERR_HOT_FULL

        # Take the way and the beats, then copy the row beats as read
        way = free[0]
        start = self.fill
        self.fill += used
        way.state = WAY_TAKEN
        way.tag = pack_hot_tag(addr, fmt, dim, start) ^ self.take_flip(HOT_TARGET_TAG, HOT_TAG_BITS)
        failed = False
        for k in range(used):
            for word in range(HOT_CODEWORDS):
                self.data_flip.pop((start + k, word), None)
            if k >= beats:
                self.data[start + k] = bytes(BEAT_BYTES)
                continue
            source = first + k * BEAT_BYTES
            if source in mem.rd_err:
                failed = True
                self.data[start + k] = bytes(BEAT_BYTES)
                continue
            if source not in mem.beats:
                raise KeyError(f"read of unmapped beat 0x{source:012x}")
            self.data[start + k] = bytes(mem.beats[source])

        # The data flip takes the first beat written from read data. A burst that the memory
        # holds back returns after the row's other bursts
        def held(burst):
            k, take = burst
            return max(mem.rd_delay.get(first + (k + j) * BEAT_BYTES, 0) for j in range(take))

        for k, take in sorted(pin_bursts(first, beats), key=held):
            for beat in range(k, k + take):
                if first + beat * BEAT_BYTES in mem.rd_err:
                    continue
                word = (self.inject >> 20) & 7
                mask = self.take_flip(HOT_TARGET_DATA, CODEWORD_BITS)
                if mask:
                    self.data_flip[(start + beat, word)] = mask
        way.side_flip = self.take_flip(HOT_TARGET_SIDE, CODEWORD_BITS) if fmt in (FMT_INT8, FMT_INT4) else 0
        way.failed = failed
        return ERR_RD if failed else 0

    def unpin(self, addr, fmt, dim):
        for way in self.find(self.ways[hot_set(addr, self.build.hot_sets)], addr, fmt, dim, (WAY_VALID,)):
            way.state = WAY_FREE

    def unpin_all(self):
        for ways in self.ways:
            for way in ways:
                way.state = WAY_FREE
        self.fill = 0

    def end_job(self):
        """Taken ways become valid, or free when their row read failed."""
        for ways in self.ways:
            for way in ways:
                if way.state == WAY_TAKEN:
                    way.state = WAY_FREE if way.failed else WAY_VALID

    # Rows written by backward jobs

    def write_update(self, addr, dim, data):
        """Copy a written FP32 row into a valid entry of the same address and D, with fresh check
        bits. Returns True when an entry was updated."""
        ways = [way for way in self.ways[hot_set(addr, self.build.hot_sets)] if way.state == WAY_VALID]
        if any(not hot_tag_good(way.tag) for way in ways):
            raise ModelUndefined(f"row 0x{addr:012x} is written while its cache set holds a tag with a parity error")
        matches = [way for way in ways if unpack_hot_tag(way.tag)[:3] == (addr, FMT_FP32, dim)]
        if len(matches) > 1:
            raise ModelUndefined(f"written row 0x{addr:012x} matches {len(matches)} ways")
        if not matches:
            return False
        beat = unpack_hot_tag(matches[0].tag)[3]
        for k in range(dim // 16):
            self.data[beat + k] = bytes(data[k * BEAT_BYTES:(k + 1) * BEAT_BYTES])
            for word in range(HOT_CODEWORDS):
                self.data_flip.pop((beat + k, word), None)
        self.count("updated")
        return True


def hot_entry_valid(addr, fmt, dim, build):
    if addr % 16 or addr >= ADDR_LIMIT or fmt > FMT_FP8_E5M2:
        return False
    return dim % 16 == 0 and 16 <= dim <= build.d_max


# Backward scatter-add

GRAD_LANES = 64
GRAD_CODEWORDS = 32
GRAD_ADDR_BITS = 42
GRAD_INJECT_ARM = 1 << 16
GRAD_INJECT_TWO = 1 << 17

# Contributions after a close that count as following it at once, for the cover points
GRAD_CLOSE_WINDOW = 6


def grad_set(addr, sets):
    """Set of a destination row: XOR of the slices of address bits 47:6, log2(sets) bits each."""
    width = sets.bit_length() - 1
    folded = 0
    bits = (addr >> 6) & ((1 << GRAD_ADDR_BITS) - 1)
    while bits:
        folded ^= bits & (sets - 1)
        bits >>= width
    return folded


def grad_row_words(dim):
    return -(-dim // GRAD_LANES)


def dy_pitch(dim, bf16):
    return round_up(dim * (2 if bf16 else 4), BEAT_BYTES)


def grad_inject_mask(value):
    """Codeword and bit mask that a GRAD_INJECT value flips."""
    bits = {value & 0x7F}
    if value & GRAD_INJECT_TWO:
        bits.add((value >> 8) & 0x7F)
    mask = 0
    for bit in bits:
        if bit < CODEWORD_BITS:
            mask |= 1 << bit
    return (value >> 18) & 0x1F, mask


@dataclass
class GradEntry:
    addr: int
    word: int
    sample: int
    feature: int
    acc: np.ndarray
    poison: bool = False
    flips: dict = field(default_factory=dict)


@dataclass
class GradWrite:
    addr: int
    data: bytes
    sample: int
    feature: int
    group: int
    failed: bool = False


class GradGroup:
    """Entries of one group with their set occupancy and word fill."""

    def __init__(self, build):
        self.build = build
        self.entries = []
        self.by_addr = {}
        self.taken = {}
        self.fill = 0

    def open(self, addr, dim):
        """Way of a new entry, or None when the group cannot take it."""
        ways = self.taken.setdefault(grad_set(addr, self.build.grad_sets), set())
        free = [way for way in range(self.build.grad_ways) if way not in ways]
        if not free or self.fill + grad_row_words(dim) > self.build.grad_words:
            return None
        ways.add(free[0])
        return free[0]


class GradUnit:
    """Counters and injection of the backward unit, which outlive a job."""

    COUNTERS = ("contrib", "merged", "rows", "groups", "corrected", "uncorrected")

    def __init__(self):
        self.reset()

    def reset(self):
        self.inject = 0
        self.counts = {name: 0 for name in self.COUNTERS}

    def count(self, name, step=1):
        self.counts[name] = min(COUNTER_MAX, self.counts[name] + step)

    def registers(self):
        """GRAD_CONTRIB, GRAD_MERGED, GRAD_ROWS, GRAD_GROUPS, GRAD_ECC_CORR and GRAD_ECC_UNCORR."""
        return [self.counts[name] for name in self.COUNTERS]

    def write_inject(self, value):
        self.inject = value

    def take_flip(self):
        """(codeword, mask) of the next accumulator word written, which disarms the injection."""
        if not self.inject & GRAD_INJECT_ARM:
            return None
        self.inject &= ~GRAD_INJECT_ARM
        return grad_inject_mask(self.inject)

    def read_word(self, entry, word):
        """Decode one accumulator word: count its codewords and report an uncorrectable one."""
        flip = entry.flips.get(word)
        if flip is None:
            return False
        flips = bin(flip[1]).count("1")
        if flips == 1:
            self.count("corrected")
        elif flips >= 2:
            self.count("uncorrected")
            return True
        return False

    def write_words(self, entry, words):
        """Write an entry's words whole, the armed flip going into the first one."""
        for word in range(words):
            entry.flips.pop(word, None)
            flip = self.take_flip()
            if flip is not None and flip[1]:
                entry.flips[word] = flip


# Job results

@dataclass
class Bag:
    positions: list = field(default_factory=list)
    indices: list = field(default_factory=list)
    weights: list = field(default_factory=list)
    errors: set = field(default_factory=set)

    @property
    def poisoned(self):
        return bool(self.errors)


@dataclass
class Completion:
    tag: int
    errors: int
    code: int
    sample_min: int
    sample_max: int
    feature: int
    poisoned: int

    def line(self):
        # Hex fields: tag (8 digits), error bits (2 digits, bit k for code k + 1, HOT_FULL in
        # bit 7), first error code (1 digit, 0 to 8), first sample low and high (4 digits each),
        # first feature (2 digits) and poisoned count (8 digits)
        return (f"{self.tag:08x} {self.errors:02x} {self.code:x} {self.sample_min:04x} "
                f"{self.sample_max:04x} {self.feature:02x} {self.poisoned:08x}")


@dataclass
class JobResult:
    desc_addr: int
    desc: Descriptor = None
    tables: list = field(default_factory=list)
    rejected: int = 0
    bags: list = field(default_factory=list)
    dense_raw: np.ndarray = None
    pooled: np.ndarray = None
    out_rows: list = field(default_factory=list)
    completion: Completion = None
    ecc_ue: list = field(default_factory=list)
    ecc_corrected: int = 0
    ecc_uncorrected: int = 0
    row_bursts: list = field(default_factory=list)
    hot_hits: list = field(default_factory=list)
    stale_hits: int = 0
    outcomes: list = field(default_factory=list)
    optional_bursts: list = field(default_factory=list)
    grad_groups: list = field(default_factory=list)
    grad_writes: list = field(default_factory=list)
    grad_events: list = field(default_factory=list)
    grad_contrib: int = 0
    grad_merged: int = 0
    hot_updated: int = 0
    grad_row_errors: list = field(default_factory=list)
    grad_closes: dict = field(default_factory=lambda: {"set": 0, "words": 0})
    grad_close_at: int = None
    grad_close_hits: int = 0

    @property
    def kind(self):
        return KIND_GATHER if self.desc is None or self.desc.kind > KIND_BACKWARD else self.desc.kind

    @property
    def features(self):
        return self.desc.features

    @property
    def out_pitch(self):
        d = self.desc
        return output_pitch(d.features, d.dim, d.dense_first, d.out_bf16)

    def output_beats(self):
        """Output beats of the job as (address, 64 bytes)."""
        beats = []
        if self.rejected:
            return beats
        for sample, row in enumerate(self.out_rows):
            base = self.desc.out_addr + sample * self.out_pitch
            for k in range(0, len(row), BEAT_BYTES):
                beats.append((base + k, row[k:k + BEAT_BYTES]))
        return beats


# Arithmetic steps. Every step replaces NaN by the canonical NaN, because x86 gives the negative
# NaN 0xFFC00000 for inf - inf and 0 x inf.

def weighted_term(weight, value):
    return canonical_f32(np.float32(weight) * value)


def pool_bag(terms, mode, length):
    """Sequential FP32 sum of the terms in index-list order."""
    acc = canonical_f32(terms[0])
    for term in terms[1:]:
        acc = canonical_f32(acc + term)
    if mode == MODE_MEAN:
        acc = canonical_f32(acc * reciprocal(length))
    return acc


def dot_products(left, right):
    """Dot products of BF16-valued rows in the four-partial order."""
    products = canonical_f32(left * right)
    count, dim = products.shape
    groups = products.reshape(count, dim // 4, 4)
    partial = groups[:, 0, :].copy()
    for m in range(1, dim // 4):
        partial = canonical_f32(partial + groups[:, m, :])
    low = canonical_f32(partial[:, 0] + partial[:, 1])
    high = canonical_f32(partial[:, 2] + partial[:, 3])
    return canonical_f32(low + high)


def interaction_row(pooled, desc):
    """Output row bytes of one sample from its BF16-valued pooled vectors."""
    features = desc.features
    first, second = np.triu_indices(features, 1)
    values = dot_products(pooled[first], pooled[second])
    if desc.dense_first:
        values = np.concatenate([pooled[0], values])
    if desc.out_bf16:
        data = f32_to_bf16_bits(values).astype("<u2").tobytes()
    else:
        data = f32_bits(canonical_f32(values)).astype("<u4").tobytes()
    pitch = output_pitch(features, desc.dim, desc.dense_first, desc.out_bf16)
    return data + bytes(pitch - len(data))


class Engine:
    """Transaction-level model of the whole engine over a memory image."""

    def __init__(self, mem, build):
        self.mem = mem
        self.build = build
        self.hot = HotCache(build)
        self.grad = GradUnit()

    def reset(self):
        """Reset empties the cache and clears the counters and injections."""
        self.hot.reset()
        self.grad.reset()

    def run_ring(self, ring_base, ring_size, num_jobs):
        results = []
        for k in range(num_jobs):
            desc_addr = ring_base + (k % ring_size) * DESC_BYTES
            results.append(self.run_job(desc_addr))
        return results

    def reject(self, result, code, tag):
        result.rejected = code
        result.completion = Completion(tag, 1 << (code - 1), code, 0, 0, 0, 0)
        return result

    def run_job(self, desc_addr, flip=None):
        """One job. flip is (sample, feature, bit positions) of an ECC_INJECT that hits the
        chunk holding element 0 of that pooled vector."""
        result = JobResult(desc_addr=desc_addr)

        # Fetch and check the descriptor. Its own checks come before the table array
        # read, because an invalid descriptor gives no table count or address to read
        data, failed = self.mem.read(desc_addr, DESC_BYTES)
        if failed:
            return self.reject(result, ERR_DESC, 0)
        desc = unpack_descriptor(data)
        result.desc = desc
        if desc.kind > KIND_BACKWARD:
            return self.reject(result, ERR_DESC_INVALID, desc.tag)
        if desc.kind == KIND_BACKWARD:
            return self.run_backward(result)
        if desc.kind != KIND_GATHER:
            return self.run_hot_job(result)
        if not descriptor_valid(desc, self.build):
            return self.reject(result, ERR_DESC_INVALID, desc.tag)

        # Fetch and check the table array
        data, failed = self.mem.read(desc.table_addr, desc.tables * TABLE_ENTRY_BYTES)
        if failed:
            return self.reject(result, ERR_DESC, desc.tag)
        tables = [unpack_table_entry(data[k * TABLE_ENTRY_BYTES:(k + 1) * TABLE_ENTRY_BYTES])
                  for k in range(desc.tables)]
        result.tables = tables
        if not all(table_valid(t, desc) for t in tables):
            return self.reject(result, ERR_DESC_INVALID, desc.tag)

        # Pool every bag
        self.bursts = result.row_bursts
        self.result = result
        features = desc.features
        dim = desc.dim
        pooled = np.zeros((desc.batch, features, dim), dtype=np.float32)
        result.dense_raw = np.zeros((desc.batch, dim), dtype=np.float32)
        bags = []
        for sample in range(desc.batch):
            sample_bags = [self.dense_bag(desc, sample, pooled, result.dense_raw)]
            for t, table in enumerate(tables):
                sample_bags.append(self.table_bag(desc, table, sample, pooled, t + 1))
            bags.append(sample_bags)
        result.bags = bags
        result.pooled = pooled
        if flip is not None:
            self.apply_flip(result, *flip)

        # Interaction rows
        result.out_rows = [interaction_row(pooled[s], desc) for s in range(desc.batch)]

        # Completion entry
        result.completion = self.completion(result)
        return result

    def apply_flip(self, result, sample, feature, bits):
        """A single flip is corrected on every read. A double flip makes the scratchpad word
        holding element 0 (elements 0 to 64/N - 1) NaN wherever it is used and reports ECC_UE
        at its sample and feature."""
        reads = codeword_reads(result.desc.features, feature, self.build.array_n)
        if len(set(bits)) == 1:
            result.ecc_corrected += reads
            return
        word = CHUNK_ELEMENTS // self.build.array_n
        result.pooled[sample, feature, :word] = bits_f32(np.uint32(FP32_QNAN))
        result.ecc_ue.append((sample, feature))
        result.ecc_uncorrected += reads

    def dense_bag(self, desc, sample, pooled, dense_raw):
        bag = Bag(positions=[0], indices=[sample], weights=[])
        size = 2 if desc.dense_bf16 else 4
        self.bursts.extend(row_bursts(desc.dense_addr + sample * desc.dim * size, desc.dim * size))
        data, failed = self.mem.read(desc.dense_addr + sample * desc.dim * size, desc.dim * size)
        if failed:
            bag.errors.add(ERR_RD)
            pooled[sample, 0] = bits_f32(np.uint32(FP32_QNAN))
            dense_raw[sample] = bits_f32(np.uint32(FP32_QNAN))
            return bag
        if desc.dense_bf16:
            values = bf16_bits_to_f32(np.frombuffer(data, dtype="<u2"))
        else:
            values = np.frombuffer(data, dtype="<f4").astype(np.float32)
        dense_raw[sample] = canonical_f32(values)
        pooled[sample, 0] = round_to_bf16(values)
        return bag

    def table_bag(self, desc, table, sample, pooled, feature):
        bag = Bag()
        width = 8 if desc.idx64 else 4
        bits = 8 * width
        dim = desc.dim

        # Bag bounds. An offset from a failed read has no value, so it is not range-checked
        raw, failed = self.mem.read_items(table.offset_addr + sample * width, 2, width)
        bounds = [signed(v, bits) for v in raw]
        for value, bad in zip(bounds, failed):
            if bad:
                bag.errors.add(ERR_RD)
            elif value < 0 or value >= OFFSET_LIMIT:
                bag.errors.add(ERR_OFFSET)
        if not any(failed) and bounds[1] < bounds[0]:
            bag.errors.add(ERR_OFFSET)
        if bag.errors:
            pooled[sample, feature] = bits_f32(np.uint32(FP32_QNAN))
            return bag

        # Indices, weights and rows of the bag
        start, end = bounds
        length = end - start
        if length == 0:
            pooled[sample, feature] = 0.0
            return bag
        bag.positions = list(range(start, end))
        raw, idx_failed = self.mem.read_items(table.index_addr + start * width, length, width)
        bag.indices = [signed(v, bits) for v in raw]
        if desc.mode == MODE_WSUM:
            raw, wt_failed = self.mem.read_items(table.weight_addr + start * 4, length, 4)
            bag.weights = list(bits_f32(np.array(raw, dtype=np.uint32)))
        else:
            wt_failed = [False] * length
        pitch = row_pitch(table.fmt, dim)
        size = row_bytes(table.fmt, dim)
        terms = []
        for k, index in enumerate(bag.indices):
            # A failed index is not range-checked and reads no row
            if idx_failed[k]:
                bag.errors.add(ERR_RD)
                continue
            if wt_failed[k]:
                bag.errors.add(ERR_RD)
            if index < 0 or index >= table.rows:
                bag.errors.add(ERR_IDX_RANGE)
                continue

            # A poisoned request is neither looked up nor read
            if wt_failed[k]:
                continue
            addr = table.base + index * pitch
            if desc.hot_lookup:
                hit = self.hot.lookup(addr, table.fmt, dim)
                if hit is not None:
                    self.result.hot_hits.append((sample, feature, addr))
                    if hit.ue:
                        bag.errors.add(ERR_ECC_UE)
                        continue
                    current, failed = self.mem.read(addr, size)
                    if failed or current != hit.data:
                        self.result.stale_hits += 1
                    terms.append(self.row_term(desc, bag, k, hit.data, table.fmt))
                    continue
            self.bursts.extend(row_bursts(addr, size))
            data, failed = self.mem.read(addr, size)
            if failed:
                bag.errors.add(ERR_RD)
                continue
            terms.append(self.row_term(desc, bag, k, data, table.fmt))
        if bag.errors:
            pooled[sample, feature] = bits_f32(np.uint32(FP32_QNAN))
            return bag
        pooled[sample, feature] = round_to_bf16(pool_bag(terms, desc.mode, length))
        return bag

    def row_term(self, desc, bag, position, data, fmt):
        value = decode_row(data, fmt, desc.dim)
        if desc.mode == MODE_WSUM:
            value = weighted_term(bag.weights[position], value)
        return value

    def run_hot_job(self, result):
        """Pin, unpin-list or unpin-all job. Entries are taken in list order, and a way taken
        by an entry whose row read fails stays taken until the job ends."""
        desc = result.desc
        if desc.kind != KIND_UNPIN_ALL and (desc.batch == 0 or bad_address(desc.table_addr)):
            return self.reject(result, ERR_DESC_INVALID, desc.tag)
        if desc.kind == KIND_UNPIN_ALL:
            self.hot.unpin_all()
            result.completion = Completion(desc.tag, 0, 0, 0, 0, 0, 0)
            return result

        for position in range(desc.batch):
            addr = desc.table_addr + position * HOT_LIST_ENTRY_BYTES
            data, failed = self.mem.read(addr, HOT_LIST_ENTRY_BYTES)
            if failed:
                result.outcomes.append(ERR_RD)
                continue
            row = int.from_bytes(data[0:8], "little")
            fmt = data[8]
            dim = int.from_bytes(data[10:12], "little")
            if not hot_entry_valid(row, fmt, dim, self.build):
                result.outcomes.append(ERR_DESC_INVALID)
            elif desc.kind == KIND_PIN:
                result.outcomes.append(self.hot.pin(self.mem, row, fmt, dim))
            else:
                self.hot.unpin(row, fmt, dim)
                result.outcomes.append(0)
        self.hot.end_job()

        # Failed entries count as poisoned, the lowest failing position is the first error
        failed = [(position, code) for position, code in enumerate(result.outcomes) if code]
        errors = 0
        for _, code in failed:
            errors |= 1 << (code - 1)
        if failed:
            position, code = failed[0]
            result.completion = Completion(desc.tag, errors, code, position, position, 0, len(failed))
        else:
            result.completion = Completion(desc.tag, 0, 0, 0, 0, 0, 0)
        return result

    # Backward jobs

    def run_backward(self, result):
        """Contributions of every lookup, table by table, collected in groups and flushed in
        order."""
        desc = result.desc
        if not descriptor_valid(desc, self.build, check_out=False):
            return self.reject(result, ERR_DESC_INVALID, desc.tag)
        data, failed = self.mem.read(desc.table_addr, desc.tables * TABLE_ENTRY_BYTES)
        if failed:
            return self.reject(result, ERR_DESC, desc.tag)
        tables = [unpack_table_entry(data[k * TABLE_ENTRY_BYTES:(k + 1) * TABLE_ENTRY_BYTES])
                  for k in range(desc.tables)]
        result.tables = tables
        if not all(table_valid(t, desc) and t.fmt == FMT_FP32 for t in tables):
            return self.reject(result, ERR_DESC_INVALID, desc.tag)

        # Walk the bags table by table and collect
        self.result = result
        self.bursts = result.row_bursts
        bags = [[Bag()] + [None] * desc.tables for _ in range(desc.batch)]
        groups = [GradGroup(self.build)]
        for t, table in enumerate(tables):
            for sample in range(desc.batch):
                bag, lookups = self.backward_bag(desc, table, sample, t + 1)
                bags[sample][t + 1] = bag
                for addr, coef in lookups:
                    self.contribute(groups, addr, coef, sample, t + 1, desc.dim)
        result.bags = bags
        result.grad_groups = [group for group in groups if group.entries]

        self.flush(result, desc.dim)
        result.completion = self.backward_completion(result)
        return result

    def backward_bag(self, desc, table, sample, feature):
        """Checks of one bag, its dY read and the (row address, coefficient) of every lookup
        that contributes."""
        bag = Bag()
        width = 8 if desc.idx64 else 4
        bits = 8 * width
        dim = desc.dim
        pitch = dy_pitch(dim, desc.dense_bf16)
        dy_addr = desc.dense_addr + (sample * desc.tables + feature - 1) * pitch

        # Bounds, as for a gather. A bag poisoned by its offsets has no length, and whether it
        # reads its dY is left open
        raw, failed = self.mem.read_items(table.offset_addr + sample * width, 2, width)
        bounds = [signed(v, bits) for v in raw]
        for value, bad in zip(bounds, failed):
            if bad:
                bag.errors.add(ERR_RD)
            elif value < 0 or value >= OFFSET_LIMIT:
                bag.errors.add(ERR_OFFSET)
        if not any(failed) and bounds[1] < bounds[0]:
            bag.errors.add(ERR_OFFSET)
        if bag.errors:
            self.result.optional_bursts.extend(row_bursts(dy_addr, pitch))
            return bag, []
        start, end = bounds
        length = end - start
        if length == 0:
            return bag, []

        # Lists
        bag.positions = list(range(start, end))
        raw, idx_failed = self.mem.read_items(table.index_addr + start * width, length, width)
        bag.indices = [signed(v, bits) for v in raw]
        if desc.mode == MODE_WSUM:
            raw, wt_failed = self.mem.read_items(table.weight_addr + start * 4, length, 4)
            bag.weights = list(bits_f32(np.array(raw, dtype=np.uint32)))
        else:
            wt_failed = [False] * length

        # Gradient, widened exactly
        self.bursts.extend(row_bursts(dy_addr, pitch))
        data, dy_failed = self.mem.read(dy_addr, pitch)
        if dy_failed:
            bag.errors.add(ERR_RD)
            grad = None
        elif desc.dense_bf16:
            grad = canonical_f32(bf16_bits_to_f32(np.frombuffer(data[:2 * dim], dtype="<u2")))
        else:
            grad = canonical_f32(np.frombuffer(data[:4 * dim], dtype="<f4"))
        if grad is not None and desc.mode == MODE_MEAN:
            grad = canonical_f32(reciprocal(length) * grad)

        lookups = []
        for k, index in enumerate(bag.indices):
            if idx_failed[k]:
                bag.errors.add(ERR_RD)
                continue
            if wt_failed[k]:
                bag.errors.add(ERR_RD)
            if index < 0 or index >= table.rows:
                bag.errors.add(ERR_IDX_RANGE)
                continue
            if wt_failed[k] or grad is None:
                continue
            coef = weighted_term(bag.weights[k], grad) if desc.mode == MODE_WSUM else grad
            lookups.append((table.base + index * 4 * dim, coef))
        return bag, lookups

    def contribute(self, groups, addr, coef, sample, feature, dim):
        """Add one contribution to the collecting group, closing it when the row finds no room."""
        grad = self.grad
        words = grad_row_words(dim)
        group = groups[-1]
        entry = group.by_addr.get(addr)

        # A contribution soon after a close to a row of the closed group
        close_at = self.result.grad_close_at
        if close_at is not None and self.result.grad_contrib - close_at <= GRAD_CLOSE_WINDOW and len(groups) > 1 \
                and addr in groups[-2].by_addr:
            self.result.grad_close_hits += 1
        if entry is not None:
            # Read-add-write of every word of the entry. An uncorrectable word poisons the entry,
            # because the sum is written back with fresh check bits
            for word in range(words):
                if grad.read_word(entry, word):
                    entry.poison = True
            entry.acc = canonical_f32(entry.acc + coef)
            grad.write_words(entry, words)
            grad.count("merged")
            self.result.grad_merged += 1
        else:
            if group.open(addr, dim) is None:
                full_set = len(group.taken[grad_set(addr, self.build.grad_sets)]) == self.build.grad_ways
                self.result.grad_closes["set" if full_set else "words"] += 1
                self.result.grad_close_at = self.result.grad_contrib
                group = GradGroup(self.build)
                groups.append(group)
                group.open(addr, dim)
            entry = GradEntry(addr, group.fill, sample, feature, coef.copy())
            group.fill += words
            group.entries.append(entry)
            group.by_addr[addr] = entry
            grad.write_words(entry, words)
        grad.count("contrib")
        self.result.grad_contrib += 1

    def flush(self, result, dim):
        """Read, add and write every row of every group in entry order."""
        grad = self.grad
        size = 4 * dim
        words = grad_row_words(dim)
        result.grad_row_errors = []
        for number, group in enumerate(result.grad_groups):
            for entry in group.entries:
                ue = entry.poison
                flipped = bool(entry.flips)
                for word in range(words):
                    if grad.read_word(entry, word):
                        ue = True

                # The read of a row already poisoned in the loop may be left out
                bursts = row_bursts(entry.addr, size)
                (result.optional_bursts if entry.poison else result.row_bursts).extend(bursts)
                result.grad_events += [("read", addr, beats, entry.poison) for addr, beats in bursts]
                data, failed = self.mem.read(entry.addr, size)
                if failed and flipped:
                    raise ModelUndefined(f"row 0x{entry.addr:012x} fails its read and holds a flipped accumulator "
                                         "word, so the flush may not decode it")
                codes = ({ERR_RD} if failed else set()) | ({ERR_ECC_UE} if ue else set())
                if codes:
                    result.grad_row_errors.append((entry.sample, entry.feature, min(codes)))
                    continue

                # New row, written back and copied into a pinned entry
                row = canonical_f32(np.frombuffer(data, dtype="<f4") + entry.acc)
                out = f32_bits(row).astype("<u4").tobytes()
                self.mem.write(entry.addr, out)
                write_failed = any(entry.addr + k in self.mem.wr_err for k in range(0, size, BEAT_BYTES))
                result.grad_writes.append(GradWrite(entry.addr, out, entry.sample, entry.feature, number,
                                                    write_failed))
                result.grad_events += [("write", addr, beats) for addr, beats in bursts]
                grad.count("rows")
                if self.hot.write_update(entry.addr, dim, out):
                    result.hot_updated += 1
            grad.count("groups")

    def backward_completion(self, result):
        """Bag and row errors, first by sample, feature and code. WR_ERR comes first only when
        nothing else failed, at the first failing row's first contribution."""
        desc = result.desc
        errors = 0
        first = None
        poisoned = 0
        faults = [(sample, feature, min(bag.errors))
                  for sample, sample_bags in enumerate(result.bags)
                  for feature, bag in enumerate(sample_bags) if feature and bag.errors]
        for key in faults + result.grad_row_errors:
            poisoned += 1
            errors |= 1 << (key[2] - 1)
            if first is None or key < first:
                first = key
        failing = [write for write in result.grad_writes if write.failed]
        if failing:
            errors |= 1 << (ERR_WR - 1)
        if first is not None:
            sample, feature, code = first
            return Completion(desc.tag, errors, code, sample, sample, feature, poisoned)
        if failing:
            return Completion(desc.tag, errors, ERR_WR, failing[0].sample, failing[0].sample, failing[0].feature,
                              poisoned)
        return Completion(desc.tag, errors, 0, 0, 0, 0, poisoned)

    def completion(self, result):
        desc = result.desc
        errors = 0
        first = None
        poisoned = 0
        for sample, sample_bags in enumerate(result.bags):
            for feature, bag in enumerate(sample_bags):
                if not bag.errors:
                    continue
                poisoned += 1
                errors |= 1 << (min(bag.errors) - 1)
                key = (sample, feature, min(bag.errors))
                if first is None or key < first:
                    first = key
        for sample, feature in result.ecc_ue:
            errors |= 1 << (ERR_ECC_UE - 1)
            key = (sample, feature, ERR_ECC_UE)
            if first is None or key < first:
                first = key

        # Write errors, reported first only when nothing else failed, at feature 0. The
        # failing sample depends on response order, so the entry allows a range
        failing = sorted({(addr - desc.out_addr) // result.out_pitch
                          for addr, _ in result.output_beats() if addr in self.mem.wr_err})
        if failing:
            errors |= 1 << (ERR_WR - 1)
        if first is not None:
            sample, feature, code = first
            return Completion(desc.tag, errors, code, sample, sample, feature, poisoned)
        if failing:
            return Completion(desc.tag, errors, ERR_WR, failing[0], failing[-1], 0, poisoned)
        return Completion(desc.tag, errors, 0, 0, 0, 0, poisoned)
