#!/usr/bin/env python3
# Reference model check against onnxruntime

import argparse
import os
import sys

import numpy as np
import onnx
import onnxruntime as ort
from onnx import TensorProto, helper, numpy_helper

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fsh_model as fm  # noqa: E402

# Pooled vectors may differ by one BF16 rounding (2^-9 relative) plus FP32 cancellation
POOL_REL_TOL = 2.0 ** -8
POOL_SUM_TOL = 2.0 ** -16

# Dot products of two such vectors
PAIR_REL_TOL = 2.0 ** -6
PAIR_SUM_TOL = 2.0 ** -14

# FP8 tables enter the graph as FP8 tensors. A whole table is cast to float before the Gather, because
# onnxruntime has no Gather on FP8
FP8_TENSOR_TYPES = {fm.FMT_FP8_E4M3: TensorProto.FLOAT8E4M3FN, fm.FMT_FP8_E5M2: TensorProto.FLOAT8E5M2}


def load_case(case_dir):
    """Memory image, build and ring of a generated case folder."""
    mem = fm.Memory()
    with open(os.path.join(case_dir, "mem.hex")) as f:
        for line in f:
            addr, data = line.split()
            mem.beats[int(addr, 16)] = bytearray(bytes.fromhex(data)[::-1])
    for name, table in (("rd_err.txt", mem.rd_err), ("wr_err.txt", mem.wr_err)):
        with open(os.path.join(case_dir, name)) as f:
            for line in f:
                addr, resp = line.split()
                table[int(addr, 16)] = int(resp)
    config = {}
    with open(os.path.join(case_dir, "config.txt")) as f:
        for line in f:
            words = line.split()
            if words and words[0] in ("build", "hot", "ring"):
                config[words[0]] = words[1:]
    build = fm.Build(*[int(v) for v in config["build"] + config["hot"]])
    ring_base, ring_size, num_jobs = int(config["ring"][0], 16), int(config["ring"][1]), int(config["ring"][2])
    return mem, build, ring_base, ring_size, num_jobs


class GraphBuilder:
    def __init__(self):
        self.nodes = []
        self.inits = []
        self.count = 0

    def name(self, stem):
        self.count += 1
        return f"{stem}_{self.count}"

    def const(self, array, stem="c"):
        name = self.name(stem)
        self.inits.append(numpy_helper.from_array(np.ascontiguousarray(array), name))
        return name

    def raw_const(self, array, tensor_type, stem="c"):
        name = self.name(stem)
        array = np.ascontiguousarray(array)
        self.inits.append(helper.make_tensor(name, tensor_type, array.shape, array.tobytes(), raw=True))
        return name

    def node(self, op, inputs, stem, **attrs):
        out = self.name(stem)
        self.nodes.append(helper.make_node(op, inputs, [out], **attrs))
        return out


def table_tensors(graph, mem, table, dim, cache):
    """Graph inputs for a whole table: values, or quantized values with scale and bias."""
    key = (table.base, table.rows, table.fmt)
    if key in cache:
        return cache[key]
    pitch = fm.row_pitch(table.fmt, dim)
    data, _ = mem.read(table.base, table.rows * pitch)
    raw = np.frombuffer(data, dtype=np.uint8).reshape(table.rows, pitch)
    if table.fmt == fm.FMT_FP32:
        entry = ("float", graph.const(raw[:, :4 * dim].copy().view("<f4").astype(np.float32), "table"))
    elif table.fmt == fm.FMT_FP16:
        half = graph.const(raw[:, :2 * dim].copy().view("<f2").astype(np.float16), "table")
        entry = ("half", half)
    elif table.fmt == fm.FMT_BF16:
        wide = raw[:, :2 * dim].copy().view("<u2").astype(np.uint32) << 16
        entry = ("float", graph.const(wide.view(np.float32), "table"))
    elif table.fmt in FP8_TENSOR_TYPES:
        codes = graph.raw_const(raw[:, :dim], FP8_TENSOR_TYPES[table.fmt], "table")
        entry = ("float", graph.node("Cast", [codes], "widen", to=TensorProto.FLOAT))
    else:
        if table.fmt == fm.FMT_INT8:
            quant = raw[:, :dim].astype(np.float32)
            tail = raw[:, dim:dim + 8]
        else:
            packed = raw[:, :dim // 2]
            quant = np.empty((table.rows, dim), dtype=np.float32)
            quant[:, 0::2] = packed & 0xF
            quant[:, 1::2] = packed >> 4
            tail = raw[:, dim // 2:dim // 2 + 8]
        scale_bias = tail.copy().view("<f4").astype(np.float32)
        entry = ("quant", graph.const(quant, "q"), graph.const(scale_bias[:, 0:1].copy(), "scale"),
                 graph.const(scale_bias[:, 1:2].copy(), "bias"))
    cache[key] = entry
    return entry


def gather_rows(graph, entry, indices):
    index_name = graph.const(np.array(indices, dtype=np.int64), "idx")
    if entry[0] == "quant":
        quant = graph.node("Gather", [entry[1], index_name], "gq", axis=0)
        scale = graph.node("Gather", [entry[2], index_name], "gs", axis=0)
        bias = graph.node("Gather", [entry[3], index_name], "gb", axis=0)
        return graph.node("Add", [graph.node("Mul", [quant, scale], "mul"), bias], "deq")
    rows = graph.node("Gather", [entry[1], index_name], "rows", axis=0)
    if entry[0] == "half":
        rows = graph.node("Cast", [rows], "cast", to=TensorProto.FLOAT)
    return rows


def job_graph(mem, result):
    """Gather, ReduceSum, Mul/Div and MatMul graph of every sample of a job."""
    desc = result.desc
    dim = desc.dim
    graph = GraphBuilder()
    cache = {}
    outputs = []
    for sample in range(desc.batch):
        vectors = []
        magnitudes = []

        # Dense vector, unrounded
        dense = result.dense_raw[sample].reshape(1, dim)
        vectors.append(graph.const(dense, "dense"))
        magnitudes.append(graph.const(np.abs(dense), "dense_abs"))

        # Pooled bags
        for t, table in enumerate(result.tables):
            bag = result.bags[sample][t + 1]
            if not bag.indices:
                zero = np.zeros((1, dim), dtype=np.float32)
                vectors.append(graph.const(zero, "empty"))
                magnitudes.append(graph.const(zero, "empty_abs"))
                continue
            rows = gather_rows(graph, table_tensors(graph, mem, table, dim, cache), bag.indices)
            if desc.mode == fm.MODE_WSUM:
                weights = graph.const(np.array(bag.weights, dtype=np.float32).reshape(-1, 1), "w")
                rows = graph.node("Mul", [rows, weights], "wrows")
            axes = graph.const(np.array([0], dtype=np.int64), "axes")
            pooled = graph.node("ReduceSum", [rows, axes], "sum", keepdims=1)
            magnitude = graph.node("ReduceSum", [graph.node("Abs", [rows], "abs"), axes], "sum_abs", keepdims=1)
            if desc.mode == fm.MODE_MEAN:
                count = graph.const(np.array([[len(bag.indices)]], dtype=np.float32), "len")
                pooled = graph.node("Div", [pooled, count], "mean")
                magnitude = graph.node("Div", [magnitude, count], "mean_abs")
            vectors.append(pooled)
            magnitudes.append(magnitude)

        matrix = graph.node("Concat", vectors, "x", axis=0)
        abs_matrix = graph.node("Concat", magnitudes, "m", axis=0)
        gram = graph.node("MatMul", [matrix, graph.node("Transpose", [matrix], "xt")], "gram")
        outputs += [matrix, abs_matrix, gram]

    shapes = [[desc.features, dim], [desc.features, dim], [desc.features, desc.features]] * desc.batch
    value_infos = [helper.make_tensor_value_info(o, TensorProto.FLOAT, s) for o, s in zip(outputs, shapes)]
    model = helper.make_model(
        helper.make_graph(graph.nodes, "fsh_job", [], value_infos, initializer=graph.inits),
        opset_imports=[helper.make_opsetid("", 19)],
    )
    model.ir_version = 9
    onnx.checker.check_model(model)
    return model, outputs


def check_job(mem, result, log=print):
    """Compare one clean job of the model with onnxruntime; returns the number of misses."""
    desc = result.desc
    model, _ = job_graph(mem, result)
    options = ort.SessionOptions()
    options.log_severity_level = 3
    session = ort.InferenceSession(model.SerializeToString(), options, providers=["CPUExecutionProvider"])
    values = session.run(None, {})
    misses = 0
    first, second = np.triu_indices(desc.features, 1)
    with np.errstate(all="ignore"):
        for sample in range(desc.batch):
            x_ort, x_abs, gram = values[3 * sample:3 * sample + 3]
            x_model = result.pooled[sample]
            pool_tol = POOL_REL_TOL * np.abs(x_ort) + POOL_SUM_TOL * x_abs
            bad = np.argwhere(~(np.abs(x_model - x_ort) <= pool_tol))
            for f, k in bad[:4]:
                log(f"onnx: job tag 0x{desc.tag:08x} sample {sample} feature {f} element {k}: "
                    f"model {x_model[f, k]!r} onnxruntime {x_ort[f, k]!r}")
            misses += len(bad)

            bound = np.abs(x_ort) + PAIR_SUM_TOL * x_abs
            pair_tol = PAIR_REL_TOL * (bound @ bound.T)
            model_pairs = fm.dot_products(x_model[first], x_model[second])
            ort_pairs = gram[first, second]
            bad = np.flatnonzero(~(np.abs(model_pairs - ort_pairs) <= pair_tol[first, second]))
            for p in bad[:4]:
                log(f"onnx: job tag 0x{desc.tag:08x} sample {sample} pair ({first[p]}, {second[p]}): "
                    f"model {model_pairs[p]!r} onnxruntime {ort_pairs[p]!r} tolerance {pair_tol[first[p], second[p]]!r}")
            misses += len(bad)
    return misses


# Backward jobs: a one-step ScatterND with reduction "add" of every lookup's coefficient onto the
# destination rows. onnxruntime adds the contributions to G one by one, where the engine sums
# each group first and adds the sum, so the two differ by rounding. Each of the k additions of a
# row element rounds once in either order, by at most 2^-24 of the sum of magnitudes, and the
# mean coefficient fp32(fp32(1/L) * g) differs from g / L by at most 2^-23 of itself, which gives
# (2k + 4) x 2^-24 of the magnitude sum, with the same number of smallest subnormals on top.
GRAD_REL_TOL = 2.0 ** -24
SMALLEST_SUBNORMAL = 2.0 ** -149


def backward_graph(mem, result):
    """Graph of the new rows, their magnitude sums and contribution counts, and the row addresses."""
    desc = result.desc
    dim = desc.dim
    pitch = fm.dy_pitch(dim, desc.dense_bf16)
    vectors = desc.batch * desc.tables
    data, _ = mem.read(desc.dense_addr, vectors * pitch)
    raw = np.frombuffer(data, dtype=np.uint8).reshape(vectors, pitch)
    graph = GraphBuilder()
    if desc.dense_bf16:
        codes = graph.raw_const(raw[:, :2 * dim].copy().view("<u2"), TensorProto.BFLOAT16, "dy")
        dy = graph.node("Cast", [codes], "dy_f32", to=TensorProto.FLOAT)
    else:
        dy = graph.const(raw[:, :4 * dim].copy().view("<f4").astype(np.float32), "dy")

    # Every lookup that contributes, named by its gradient vector, row and scale
    rows = {}
    dy_index, positions, scales, divisors = [], [], [], []
    for t, table in enumerate(result.tables):
        for sample in range(desc.batch):
            bag = result.bags[sample][t + 1]
            for k, index in enumerate(bag.indices):
                addr = table.base + index * 4 * dim
                positions.append(rows.setdefault(addr, len(rows)))
                dy_index.append(sample * desc.tables + t)
                scales.append(bag.weights[k] if desc.mode == fm.MODE_WSUM else np.float32(1.0))
                divisors.append(len(bag.indices) if desc.mode == fm.MODE_MEAN else 1)
    if not rows:
        return None, []
    addrs = sorted(rows, key=rows.get)
    before = np.stack([np.frombuffer(mem.read(addr, 4 * dim)[0], dtype="<f4") for addr in addrs]).astype(np.float32)

    gathered = graph.node("Gather", [dy, graph.const(np.array(dy_index, dtype=np.int64), "dy_idx")], "g", axis=0)
    updates = graph.node("Mul", [gathered, graph.const(np.array(scales, dtype=np.float32).reshape(-1, 1), "w")], "wg")
    updates = graph.node("Div", [updates, graph.const(np.array(divisors, dtype=np.float32).reshape(-1, 1), "len")], "c")
    where = graph.const(np.array(positions, dtype=np.int64).reshape(-1, 1), "pos")
    table_name = graph.const(before, "rows")
    new_rows = graph.node("ScatterND", [table_name, where, updates], "new", reduction="add")
    magnitude = graph.node("ScatterND", [graph.node("Abs", [table_name], "abs_rows"), where,
                                         graph.node("Abs", [updates], "abs_c")], "mag", reduction="add")
    ones = graph.const(np.ones((len(positions), dim), dtype=np.float32), "one")
    counts = graph.node("ScatterND", [graph.const(np.zeros_like(before), "zero"), where, ones], "count",
                        reduction="add")
    outputs = [new_rows, magnitude, counts]
    value_infos = [helper.make_tensor_value_info(o, TensorProto.FLOAT, [len(addrs), dim]) for o in outputs]
    model = helper.make_model(
        helper.make_graph(graph.nodes, "fsh_backward", [], value_infos, initializer=graph.inits),
        opset_imports=[helper.make_opsetid("", 19)],
    )
    model.ir_version = 9
    onnx.checker.check_model(model)
    return model, addrs


def check_backward(mem, result, log=print):
    """Compare the rows a clean backward job leaves, from the memory before it; returns the number
    of misses and of elements left out because their magnitude sum is not finite."""
    desc = result.desc
    model, addrs = backward_graph(mem, result)
    if model is None:
        return 0, 0
    options = ort.SessionOptions()
    options.log_severity_level = 3
    session = ort.InferenceSession(model.SerializeToString(), options, providers=["CPUExecutionProvider"])
    new_rows, magnitude, counts = session.run(None, {})
    final = {write.addr: np.frombuffer(write.data, dtype="<f4") for write in result.grad_writes}
    misses = 0
    skipped = 0
    with np.errstate(all="ignore"):
        for k, addr in enumerate(addrs):
            got = final.get(addr)
            if got is None:
                log(f"onnx: job tag 0x{desc.tag:08x} row 0x{addr:012x} not written by the model")
                misses += 1
                continue
            finite = np.isfinite(magnitude[k])
            skipped += int(np.sum(~finite))
            tol = (2 * counts[k] + 4) * (GRAD_REL_TOL * magnitude[k] + SMALLEST_SUBNORMAL)
            bad = np.flatnonzero(finite & ~(np.abs(got - new_rows[k]) <= tol))
            for e in bad[:4]:
                log(f"onnx: job tag 0x{desc.tag:08x} row 0x{addr:012x} element {e}: model {got[e]!r} "
                    f"onnxruntime {new_rows[k][e]!r} tolerance {tol[e]!r}")
            misses += len(bad)
    return misses, skipped


def apply_writes(mem, result):
    for write in result.grad_writes:
        mem.write(write.addr, write.data)


def clean(result):
    """A gather job without errors and with finite values. A job whose cache hits read a copy
    that memory no longer holds is left out, because the graph reads memory."""
    if result.kind != fm.KIND_GATHER or result.rejected or result.completion.errors or result.stale_hits:
        return False
    return bool(np.all(np.isfinite(result.pooled))) and bool(np.all(np.isfinite(result.dense_raw)))


def check_results(mem, results, log=print):
    """Check every clean job. The memory is the image before the first job, and the rows that
    backward jobs write are carried into a copy of it in ring order."""
    checked = 0
    misses = 0
    if any(r.grad_writes for r in results):
        copy = fm.Memory()
        copy.beats = {beat: bytearray(data) for beat, data in mem.beats.items()}
        mem = copy
    for k, result in enumerate(results):
        if result.kind == fm.KIND_BACKWARD and not result.rejected:
            if result.completion.errors:
                log(f"onnx: backward job {k} skipped (errors 0x{result.completion.errors:02x})")
            else:
                job_misses, skipped = check_backward(mem, result, log)
                desc = result.desc
                log(f"onnx: backward job {k} B {desc.batch} T {desc.tables} D {desc.dim} mode {desc.mode}: "
                    f"{'match' if job_misses == 0 else f'{job_misses} misses'}, {len(result.grad_writes)} rows, "
                    f"{skipped} elements of infinite magnitude left out")
                checked += 1
                misses += job_misses
            apply_writes(mem, result)
            continue
        if not clean(result):
            log(f"onnx: job {k} skipped (pin or unpin, rejected, poisoned, not finite or stale cache hits)")
            continue
        job_misses = check_job(mem, result, log)
        desc = result.desc
        log(f"onnx: job {k} B {desc.batch} F {desc.features} D {desc.dim} mode {desc.mode}: "
            f"{'match' if job_misses == 0 else f'{job_misses} misses'}")
        checked += 1
        misses += job_misses
    return checked, misses


def main():
    parser = argparse.ArgumentParser(description="Compare the reference model of a case with onnxruntime")
    parser.add_argument("case_dir", help="case folder written by fsh_gen.py")
    args = parser.parse_args()
    mem, build, ring_base, ring_size, num_jobs = load_case(args.case_dir)
    with np.errstate(over="ignore", invalid="ignore"):
        results = fm.Engine(mem, build).run_ring(ring_base, ring_size, num_jobs)
    checked, misses = check_results(mem, results)
    if checked == 0 or misses:
        print(f"FAIL onnx: {checked} jobs checked, {misses} misses")
        sys.exit(1)
    print(f"PASS onnx: {checked} jobs checked")


if __name__ == "__main__":
    main()
