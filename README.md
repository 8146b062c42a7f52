# Feshie-EMB

Feshie-EMB is an embedding gather, pooling and feature-interaction engine for
recommendation inference. It reads embedding rows over AXI4, pools every bag
into one vector, keeps the pooled vectors of a sample in an on-chip
scratchpad and writes the strict upper triangle of their pairwise dot
products to memory. The cycle at which a sample's interaction row is ready
follows a closed formula, so a static compiler can schedule the layers after
it.

```
 AXI4-Lite -> cmd --job--> idx --row requests--> issue ==AR==> read ports
               ^            | bag tokens            |               || R
               |            v                       v               vv
               |           rob <----- reservations ------------------+
               |            | row pieces in bag order
               |            v
               |           deq --> pool --> spad ==> ia --> flat --> ow ==AW/W/B==> write port
               +---------------------- job end, status --------------------+
```

The specification is `doc/interface.rst`. The unit interfaces and rules are
in `doc/microarchitecture.rst`, and each unit has its own page in
`doc/units/`. Software sees the block through `sw/fsh_regs.h`.

## Status

All ten units are built in their planned microarchitecture and wired in
`fsh_top`. Jobs run end to end: the top-level test runs one FP32 sum job at
F = 2 and seeded random sum jobs (FP32, FP16 and BF16 tables, D from 16 to
D_MAX, F from 2 to F_MAX, bags of 0 to 64 rows, both output formats, both
dense placements, random backpressure on every port) on the default build
and on the small build (8 by 8 array, one read port, D_MAX 64, F_MAX 16),
and compares every output byte and completion entry with the reference
model bit for bit.

| Feature | State |
|---|---|
| Descriptor ring, doorbell, completion queue, interrupt, cycle stamps | built, unit test and top-level test |
| INT32 and INT64 indices and offsets, range checks, empty bags, reciprocals | built, unit test |
| Row bursts over one or two ports, 4 KB split, reorder buffer, release window | built, unit test and top-level test |
| FP32, FP16, BF16 tables | built, unit test and top-level test |
| INT8 and INT4 tables, weighted sum and mean | built, unit test and top-level directed cases |
| Pooling with interleaved bags, BF16 rounding | built, unit test and top-level test |
| Scratchpad with SECDED, ECC injection, start gate | built, unit test and top-level test |
| Interaction array with the fixed latency formula | built, unit test at every F for N = 16, 8, 2; top-level latency monitor (`make test-top TOP_IA_LATENCY=1`) |
| Flatten, output buffer, FP32 and BF16 output, output writer | built, unit test and top-level test |
| Error reporting (descriptor, offset, index, read, write) | built, unit tests and top-level directed cases |
| ECC error reporting | built, scratchpad unit test only |

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Interaction latency | equal to T(F) x D + ((F - 2) mod N) + K for every F and D, no variation | equal for every sample, every F from 2 to F_MAX on both builds, under random backpressure | `make test-ia`, `make test-top-directed` (cases `latency_every_f_n16`, `latency_every_f_n8`) |
| Gather | at least 90% of 128 bytes a cycle | 99.1% into the pooling unit, 98.7% at the read ports | `make measure-gather` |
| Overlap | within 5% of max(gather, 10 x D + overhead) at F = 64, D = 128, 8 lookups | 1280.2 cycles a sample against 1280 (1.000) | `make measure-overlap` |
| Bit-exact results | at least 99% of jobs | every job of `test-top` and `test-top-directed` matches the model bit for bit | `make test-top`, `make test-top-directed` |
| Row requests | one a cycle | 0.9998 a cycle at 32 lookups a bag | `make test-idx` |

K is 42 for the 16 by 16 array, 34 for 8 by 8 and 28 for 2 by 2. The
gather and overlap runs use BF16 rows, a memory latency of 190 to 210 cycles,
random out-of-order return and 10% ready stalls. The design has not been
synthesized yet, so no clock figure is claimed.

Open items, failing tests and missed targets are listed in
`doc/known_issues.rst`.

## Running the tests

You need Verilator 5.052, slang, Yosys with `read_slang`, GNU make and
Python 3.11 with the packages in `dv/requirements.txt`. The continuous
integration script `.ci/run` installs the Python packages into
`build/venv` and then runs the test command:

```
make lint test elab mutants formal
```

Continuous integration runs `.ci/run`, which installs the Python packages
and then runs the five targets below. Each test group writes its log to
`build/logs/`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the small build (8 by 8 array, one read port, D_MAX 64, F_MAX 16). Waivers and their reasons are in `rtl/lint.vlt` or inline. |
| `make test` | Every test group below, four at a time, from random initial state on fixed seeds, with the bound checkers compiled in. A group listed in `KNOWN_FAIL` in the Makefile still runs, and its failure is reported but not counted. |
| `make elab` | Yosys reads the whole design with `read_slang` and finds no latch, combinational loop, undriven or multiply driven net. |
| `make mutants` | The one-line faults of `dv/mutants/table.tsv` (29 rows), each applied to a copy and run against the test the table names. These are deliberate test bugs. Survivors are listed with their reasons in `dv/mutants/survivors.tsv`, and an unlisted survivor fails. |
| `make formal` | SymbiYosys proofs at small sizes (2 by 2 array, D = 16, F up to 6, 4 IDs): each pair produced once at its flattened index, the latency formula, no output slot overwritten before it is written out and no live ID reissued are proved; in-order single release from the release window is a bounded proof of 18 cycles. `doc/formal.rst` gives the harnesses and sizes. |

| Test group | Covers |
|---|---|
| `test-prims` | SECDED (every single and double flip), FIFO, skid buffer, arbiter, RAM models, reset synchronizer |
| `test-fp` | FP32 add and multiply, BF16 product and the conversions against NumPy and ml-dtypes, corner classes and 200,000 random vectors per operator |
| `test-cmd` | registers, ring, descriptor checks, jobs in flight, completion queue full, stop and idle, reset in mid-traffic |
| `test-idx` | bag and row-request streams against a model, every offset and index error rule, long bags, reciprocals, the row-request rate |
| `test-rob` | issuer and reorder buffer: out-of-order interleaved return on both ports, 4 KB splits, errors, admission rules, shared control IDs |
| `test-rob_gather` | release rate at BF16 D = 128, 32 rows a bag, 200-cycle latency, out-of-order return, 10% AR stalls (target 0.90) |
| `test-pool` | dequantizer and pooling unit: interleaving at every D from 16 to 256, every format and mode, empty and poisoned bags, enable stalls |
| `test-spad` | scratchpad banks, reads, start gate, counters, ECC injection and counters, random initial contents |
| `test-ia` | every tile's results against NumPy in the specified order, masking, dense copy and the latency at every F for N = 16, 8 and 2 |
| `test-flat`, `test-ow` | output row layout and conversion, write bursts, 4 KB, 32 outstanding, write errors, job ends and stamps |
| `test-model` | reference model self-checks and the onnxruntime cross-check |
| `test-top` | one FP32 sum job at F = 2, then seeded random sum jobs on both builds, with a reset in mid-traffic and the interaction latency checked on every sample |
| `test-top-directed` | the directed cases of the design review table and the interface corner cases, on both builds, with the interaction latency checked on every sample |
| `test-measure` | the gather and overlap targets (`make measure-gather`, `make measure-overlap`); a missed target fails |

The reference model (`dv/model/fsh_model.py`) is written from the interface
specification. onnxruntime runs the same jobs as a Gather, ReduceSum,
Mul or Div and MatMul graph. Because it adds in its own order and keeps the
pooled vectors in FP32, a result may differ from the model by 2^-6 of the dot
product of the absolute pooled vectors, and that is the tolerance of the
cross-check.

`make model` runs the two Murphi models of the issuer and reorder buffer
protocol (Debian package `rumur`) outside CI. `make measure-gather` and
`make measure-overlap` measure the gather and overlap targets at the top
level.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one module per file, file list `rtl/fsh.f` |
| `dv/` | testbenches, bound checkers (`dv/chk/`), reference model (`dv/model/`), test cases and mutants |
| `doc/` | specification, microarchitecture, unit pages, design review, known issues |
| `syn/` | Yosys elaboration script and synthesis set-up |
| `sw/` | C register header |
