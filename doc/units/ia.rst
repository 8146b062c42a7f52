==================================
Interaction array and sequencer
==================================

The interaction array (``fsh_ia``) computes the strict upper triangle of the
pairwise dot products of a sample's pooled vectors. It is an N by N array of
output-stationary processing elements, where N is ``ARRAY_N``. The sequencer
walks the sample's tiles in the order of the interface specification, reads
the operands of each tile from the scratchpad one chunk at a time, and
streams them into the array, one element of every row feature and column
feature per cycle. A tile takes exactly D cycles and the next tile follows
without a gap, also when the next tile belongs to the next sample. Results
leave through a combiner and a deskew stage per column, one tile row per
cycle, to the flatten unit.

Nothing in the array or after it has a ready signal. Once a sample has
started, its timing depends only on F and D.

=================  ===========================================================
Module             Contents
=================  ===========================================================
``fsh_ia``         top of the unit, PE grid, drain token chain
``fsh_ia_seq``     start gate, tile walk, read requests, stream control
``fsh_ia_feed``    read tracking, response capture, element select, skew,
                   dense copy, sample start, ECC_UE merge, slot release
``fsh_ia_pe``      one processing element
``fsh_ia_comb``    partial-sum bus, combiner adders and deskew of one column
``fsh_ia_out``     tile and status queues, row masks, tile rows, sample done
=================  ===========================================================

Ports
=====

Widths use N for ``ARRAY_N``. ``ia_spad_rd_chunk`` is
ceil(log2(ceil(``D_MAX`` x N / 64))) bits wide, and at least one bit.

=========================  =====  ==============  ============================================
Port                       Dir    Width           Description
=========================  =====  ==============  ============================================
``clk``                    in     1
``rst_n``                  in     1               asynchronous reset of the control state
``spad_ia_start_valid``    in     1               sample start, no ready
``spad_ia_start``          in     ``sample_t``
``ia_spad_start_ready``    out    1               level, see the start gate
``ia_spad_rd_valid``       out    1               operand read, no ready
``ia_spad_rd_slot``        out    1               ``meta.serial[0]``
``ia_spad_rd_feature``     out    ``FEAT_W``      first feature of the group, a multiple of N
``ia_spad_rd_chunk``       out    see above       chunk of 64/N elements within the feature
``ia_spad_rd_mask``        out    N               lanes whose feature is below F
``spad_ia_rd_valid``       in     1               ``SPAD_RD_LAT`` cycles after the read
``spad_ia_rd_data``        in     1024            element e of lane i at bits
                                                  16(i x 64/N + e) to 16(i x 64/N + e) + 15
``spad_ia_rd_ue``          in     N               lane held an uncorrectable word
``ia_spad_release``        out    1               pulse, the slot is no longer read
``ia_spad_release_slot``   out    1
``ia_flat_start_valid``    out    1               pulse, the sample's stream starts
``ia_flat_start``          out    ``sample_t``    the sample's start token, held until the
                                                  next start
``ia_flat_dense_valid``    out    1               dense element
``ia_flat_dense_index``    out    8               element k
``ia_flat_dense_data``     out    16              BF16 element k of feature 0
``ia_flat_row_valid``      out    1               tile row with at least one pair
``ia_flat_row_feature``    out    ``FEAT_W``      feature i of the row
``ia_flat_row_col``        out    ``FEAT_W``      feature j of column 0, a multiple of N
``ia_flat_row_mask``       out    N               lane l holds pair (i, col + l)
``ia_flat_row_data``       out    32 x N          FP32 result of lane l at bits 32l to 32l + 31
``ia_flat_done_valid``     out    1               with the sample's last tile row
``ia_flat_done``           out    ``sstat_t``     the sample's status with ECC_UE merged
=========================  =====  ==============  ============================================

Sequencer
=========

Tile walk
---------

The sequencer keeps the first feature of the current row group and column
group, and the step k of the tile (0 to D - 1). When the column group reaches
the group of the last feature, the row group moves on by N and the column
group restarts at the new row group, so the tiles (I, J), I <= J, are visited
row by row. The last tile is (nb - 1, nb - 1), or (nb - 2, nb - 1) when F mod
N equals 1, and the walk ends after its step D - 1. A sample therefore takes
T(F) x D cycles.

Read schedule
-------------

A read returns one chunk of 64/N elements for every lane of a feature group,
so a chunk covers 64/N steps. In the first step of each chunk the sequencer
reads the row group and in the second step the column group. A diagonal
tile reads its group once, and the column side takes the same chunk. With
N = 2 a chunk holds 32 elements, so the last chunk of a tile may be only
half used when D is an odd multiple of 16. Elements at or above D are never
fed to the array.

The first read of a sample is on the port two cycles after its start token,
as the scratchpad requires. Lanes of features at or above F are masked, and
the scratchpad returns them as zero with no error.

Start gate
----------

``ia_spad_start_ready`` is registered. It is high in a cycle when a start
token presented in that cycle would find the sequencer free when the start
delay of one cycle ends. If the previous sample started in cycle c0, the gate
is high from cycle c0 + T(F) x D on, and it is low in the cycle after every
start. A token accepted in the first cycle the gate opens starts its first
tile directly after the previous sample's last tile. A token that comes
later leaves a gap of the same length.

Operand feed
============

The response of a row read is captured into the row chunk register and the
response of a column read into the column chunk register. After a row read
of a diagonal tile the column chunk register copies the row chunk one cycle
later, as if it had made its own read. Each step selects element k mod 64/N
of every lane, the row side one cycle before the column side, which matches
the one-cycle offset of the two reads.

The array is fed with the classic systolic skew. Row lane i enters
column 0 of row i with i cycles of delay and moves one PE to the right per
cycle, and column lane j enters row 0 of column j with j cycles of delay and
moves one PE down per cycle. PE (i, j) therefore sees element k of both of
its features in the same cycle, i + j cycles after PE (0, 0). The row side
has one more skew register than the column side to absorb the read offset.

The load flag, which marks the first four steps of a tile, moves along each
row with the row operands, ``BF16_MUL_STAGES`` cycles behind them, so it
reaches every PE together with the product it applies to. Idle cycles feed
zero operands with the load flag set.

The dense copy is taken from row lane 0 of the sample's first tile, which is
feature 0. ``ia_flat_start_valid`` and dense element 0 are asserted in the
same cycle, and elements 1 to D - 1 follow in consecutive cycles. A word with
an uncorrectable error arrives as NaN and is copied as it is. The copy is
sent for every sample, and the flatten unit uses it when ``dense_first`` is
set.

Processing element
==================

Each PE registers its two BF16 operands and the load flag, passes them to
its right and lower neighbours, and multiplies the operands exactly with
``fsh_bf16_mul``. The product enters a four-stage ``fsh_fp32_add`` whose
output feeds back into its input, so the adder loop holds the four partial
sums s0 to s3 of the specification, by k mod 4, and each sum sees its
products in increasing k.

During the first four steps of a tile the loop input is replaced by -0.0,
so s_r starts as the product p_r itself. Adding -0.0 returns every value
unchanged under round-to-nearest-even, -0.0 and NaN included, and this
avoids a bypass around the adder. In those four cycles the loop output
carries the previous tile's final sums, which the column bus takes, so
tiles need no gap.

Column combiner and deskew
==========================

The drain token of column j is a pulse one cycle before PE (0, j) holds its
final s0. Inside the combiner it shifts through N + 3 flops. Partial sum r
of row i is on the PE's adder output i + r cycles after the token, and at
that time the token selects it onto bus r with an AND-OR tree. Tiles are at
least 16 cycles apart, so every bus has one source in any cycle. The buses
are registered.

Three ``fsh_fp32_add`` form the result. s0 is held one cycle and added to
s1, s2 is held one cycle and added to s3, the first sum is delayed two cycles
to meet the second, and the third adder adds them. The result is therefore
fp32(fp32(s0 + s1) + fp32(s2 + s3)), as specified. Column j then delays its
result by N - 1 - j cycles, so all columns of a tile row leave together, and
row i leaves i cycles after row 0.

Output
======

The sequencer pushes a descriptor of every tile (row group, column group,
diagonal, last feature, last tile of the sample) into the tile queue in the
tile's first step. The drain token of the last column, delayed by the
combiner depth, pops it one cycle before row 0 of the tile leaves the
combiners. For the N rows of the tile the output stage computes

    mask bit l = (col + l < F) and (l > i for a diagonal tile)

and registers the row, its mask and the N results. A row with an empty mask
is not asserted. The rows of a sample come out in visit order, and rows of a
sample can follow the ``ia_flat_start_valid`` of the next sample. A row
belongs to the oldest sample whose done has not been seen.

``ia_flat_done_valid`` is asserted with row (F - 2) mod N of the last tile,
which is the sample's last row, and ``ia_flat_done`` comes from the status
queue.

ECC_UE and slot release
=======================

Every read response is checked against its own lane mask. The lowest lane
with ``spad_ia_rd_ue`` set gives a failing feature, and the lowest failing
feature of all reads of the sample is kept. When the sample's last response
has passed, its status is merged and pushed into the status queue. The
merge sets the ``ECC_UE`` bit in ``errs``, and replaces the first error by
``ECC_UE`` at the failing feature when the sample had no error, when the
failing feature is lower than the first error's feature, or when the
features are equal and the first error's code is higher. ``poisoned`` is
unchanged.

``ia_spad_release`` pulses once per sample, with the sample's slot, two
cycles after the sample's last read response.

Pipeline depths and latency
===========================

The interaction latency of the interface specification is measured from
the cycle of the start token to the cycle of the flatten unit's write of the
sample's last row. It is L(F, D) = T(F) x D + ((F - 2) mod N) + K. The
following depths form K. All of them are set in ``fsh_pkg``.

==================================  ============================  =====
Depth                               Name                          Value
==================================  ============================  =====
start token to the first step       ``IA_START_DELAY``            1
step to read request                ``IA_RD_REQ_STAGES``          1
scratchpad read                     ``SPAD_RD_LAT``               4
response capture                    ``IA_RD_CAPTURE_STAGES``      1
column read after row read          ``IA_COL_READ_OFFSET``        1
element select to feed register     ``IA_FEED_STAGES``            1
PE operand register                 ``IA_PE_INPUT_STAGES``        1
multiplier                          ``BF16_MUL_STAGES``           2
adder loop                          ``FP_ADD_STAGES``             4
partial-sum bus                     ``IA_BUS_STAGES``             1
second and third combiner adder     ``IA_COMBINE_STAGES``         8
deskew                              ``ia_deskew_stages(N)``       N - 1
output register                     ``IA_OUT_STAGES``             1
flatten unit write                  ``FLAT_WR_DELAY``             2
==================================  ============================  =====

The last operand of a sample enters in the last of its T(F) x D cycles, so
K is the sum of the table less one. ``ia_latency_k(N)`` in ``fsh_pkg``
returns it and ``IA_LATENCY_K`` holds it for the default build. The skew of
PE (i, j) is i + j and the deskew of column j is N - 1 - j, so every result
of row i leaves i + N - 1 cycles after the PE (0, 0) path, and row i is the
(F - 2) mod N term for the last row.

With the package values in the table:

======  =====
N       K
======  =====
16      42
8       34
2       28
======  =====

Row i of tile t of a sample whose start token came in cycle c is on the
output in cycle c + (t + 1) x D + i + K - ``FLAT_WR_DELAY``. The sample start
and dense element 0 are on the output in cycle c + 1 + ``IA_RD_REQ_STAGES`` +
``SPAD_RD_LAT`` + ``IA_RD_CAPTURE_STAGES`` + ``IA_COL_READ_OFFSET`` +
``IA_FEED_STAGES``.

Resources
=========

===================================  ====================================
Item                                 Count
===================================  ====================================
PEs (multiplier, adder, 33 flops)    N x N
combiner adders                      3 x N
chunk registers                      2 x 1024 flops
operand skew flops                   16 x (N(N + 1)/2 + N(N + 3)/2)
deskew flops                         32 x N(N - 1)/2
tile and status queues               ``fsh_fifo``, depth from the pipeline
                                     span at D = 16
===================================  ====================================

Verification
============

``make test-ia`` writes the vectors of three builds with ``ia_vectors.py``,
builds the three testbenches in parallel and runs each. The testbench
plays the scratchpad with two slots, fixed read latency, zero data for
masked lanes and random content outside each sample. A slot is filled only
after the sample two before has released it. Each sample is started either
as soon as the gate opens or a random number of cycles later.

The reference computes every pair in NumPy float32 in the specified order:
products of the BF16 values, four partial sums by k mod 4 and the combine.
NaN results are compared as the canonical NaN. Value mixes are normal
values, a mix of special encodings (signed zeros, subnormals, infinities,
NaN with payloads, the largest and smallest normal values), values whose
products fall near the FP32 subnormal range, values whose products
overflow, vectors of signed zeros, and pairs that cancel exactly. A quarter
of the samples carry one to three uncorrectable words.

=====  ======  =====  ===================================================
N      D_MAX   F_MAX  Samples
=====  ======  =====  ===================================================
16     256     64     every F at D = 16, F = 2, 16, 17, 33, 64 and one
                      random F at D = 64 and 256, 4 random
8      64      16     every F at D = 16, 32, 48 and 64, 12 random
2      16      6      every F at D = 16, 24 random
=====  ======  =====  ===================================================

For every sample the testbench checks every pair once at its row and lane,
the exact row masks, the dense copy, the start token and the merged status
at done. It checks the latency formula, that the gate matches the model in
every cycle, that a sample started at the opening of the gate follows the
previous one without a gap, the read count, and that no slot is read after
its release. It fails unless it has seen back-to-back and late starts,
ECC_UE both as the first error and behind a pooling error, -0.0, NaN,
infinite and subnormal results, and every F from 2 to ``F_MAX``.

================  ========================================================
Checker           Assertions
================  ========================================================
``fsh_ia_chk``    quiet outputs in reset, start only while the gate is
                  open, gate closed after a start, read groups aligned
                  with contiguous masks, response latency, masked lanes
                  zero without error, row masks within i < j, done with a
                  row, dense order, no overflow or underrun of the tile
                  and status queues
================  ========================================================
