=============================
Dequantizer and pooling unit
=============================

The dequantizer (``fsh_deq``) turns every row piece released by the reorder
buffer into 64 FP32 lanes, and the pooling unit (``fsh_pool``) adds the
pieces of each bag into its accumulators and writes every finished
64-element chunk to the scratchpad as BF16. Together with the reorder
buffer's release register they form one pipeline with no ready signal
inside it. Every register of that pipeline advances only on a clock edge
that ends a cycle in which ``pool_pipe_en`` is high (an enabled edge), so
the spacing of pieces at release is their spacing at the adders.

Lane l of a chunk always holds element 64c + l of the row, where c is the
chunk number, in the dequantizer, in the accumulators and in the pooled
vector.

Both units take a parameter ``LANES`` (default ``POOL_LANES``), which you can
lower to an even count only to lay them out at a reduced size. Such a build
keeps lanes 0 to LANES/2 - 1 and 32 to 31 + LANES/2 of every chunk, and
writes the other lanes as zero.

Ports
=====

``fsh_deq``
-----------

==================  =====  ============  ============================================
Port                Dir    Type          Description
==================  =====  ============  ============================================
``clk``             in     1
``rst_n``           in     1             asynchronous reset of the valid flags
``pool_pipe_en``    in     1             common enable
``rob_deq_valid``   in     1             piece in the release register
``rob_deq_piece``   in     ``rel_t``     piece, three beats and the granule
``deq_pool_valid``  out    1             registered
``deq_pool_piece``  out    ``dpiece_t``  piece control and 64 FP32 lanes, lane l in
                                         bits 32l to 32l + 31
==================  =====  ============  ============================================

``fsh_pool``
------------

=======================  =====  ============  =========================================
Port                     Dir    Type          Description
=======================  =====  ============  =========================================
``clk``                  in     1
``rst_n``                in     1             asynchronous reset of the control state
``deq_pool_valid``       in     1             dequantized piece
``deq_pool_piece``       in     ``dpiece_t``
``pool_pipe_en``         out    1             common enable
``pool_spad_valid``      out    1             pooled chunk, held until taken
``spad_pool_ready``      in     1
``pool_spad_vec``        out    ``pvec_t``    lane l in bits 16l to 16l + 15
=======================  =====  ============  =========================================

``dpiece_t`` and ``pctl_t`` (the piece control, which is ``rel_t`` without
data, scale, bias, granule and ``last_piece``) are defined in ``fsh_pkg``.

Pipeline depths
===============

All depths count enabled edges. They are set in ``fsh_pkg`` as
``DEQ_STAGES`` and ``POOL_STAGES``.

==========================================  ===================  =====
Stage                                       Depth                Value
==========================================  ===================  =====
Dequantizer: align, extract and widen       1                    1
Dequantizer: scale multiply                 ``FP_MUL_STAGES``    3
Dequantizer: bias add                       ``FP_ADD_STAGES``    4
**Dequantizer** (``DEQ_STAGES``)                                 **8**
Pool: weight multiply or plain delay        ``FP_MUL_STAGES``    3
Pool: adder loop                            ``FP_ADD_STAGES``    4
Pool: chunk capture                         1                    1
Pool: mean multiply or BF16 hold            ``FP_MUL_STAGES``    3
Pool: output register                       1                    1
**Pooling unit** (``POOL_STAGES``)                               **12**
==========================================  ===================  =====

A piece that sits in the release register in an enabled cycle appears on
``deq_pool_valid`` after ``DEQ_STAGES`` enabled edges. If it completes a
chunk, that chunk is in the output register (``pool_spad_valid``) after
another ``POOL_STAGES`` enabled edges, 20 in all. Every piece takes the same
path whatever its format and mode, so chunks leave in the order in which
their completing pieces were released, and at most one leaves per cycle.

Dequantizer
===========

``rob_deq_piece.data`` holds three beats, beat 0 in bits 0 to 511, and byte
k of a beat in bits 8k + 7 to 8k. The piece starts at byte 16 x ``gran`` of
this window, and the dequantizer takes the 128 bytes from there.

======  ========  =========================================  ===============
Format  Elements  Lane l reads                               Lanes written
======  ========  =========================================  ===============
FP32    32        bytes 4(l mod 32) to 4(l mod 32) + 3       0 to 31 for
                                                             half 0, 32 to
                                                             63 for half 1
FP16    64        bytes 2l and 2l + 1                        0 to 63
BF16    64        bytes 2l and 2l + 1                        0 to 63
INT8    64        byte l                                     0 to 63
INT4    64        bits 4l to 4l + 3 (byte l/2, low nibble    0 to 63
                  for even l)
FP8     64        byte l                                     0 to 63
======  ========  =========================================  ===============

FP16 and BF16 are widened by ``fsh_fp16_to_fp32`` and ``fsh_bf16_to_fp32``.
An FP8 E4M3 or E5M2 byte is widened to FP32 in the same stage, exactly and
with the encodings of the interface specification, section FP8 encodings.
Its subnormals become normal FP32 values, an E5M2 infinity keeps its sign,
and a NaN byte gives a NaN that the float path below makes canonical. Every
lane then passes one ``fsh_fp32_u8_mul``, which multiplies an FP32 operand
by an unsigned byte, and one ``fsh_fp32_add``. A quantized lane multiplies
the scale by its value q (an INT4 value is padded to eight bits) and
computes ``fp32(fp32(scale * q) + bias)``. A float lane (FP32, FP16, BF16
and both FP8 formats) computes ``x * 1 + (-0.0)``, which returns x exactly,
with subnormals kept and any NaN made canonical, so every format has the
same depth without a separate delay line.

Lanes at or above D in a partial last chunk, and the other half of an FP32
piece, are forced to zero at the input. Their outputs carry no meaning, and
the pooling unit never writes them into an accumulator or onto the output.

The piece control (``pctl_t``, the weight included) leaves with the lanes,
unchanged, ``DEQ_STAGES`` enabled edges after the piece sat in the release
register. Empty and poisoned pieces take the same path, and their lanes
carry no meaning. Nor do the lanes and the control while ``deq_pool_valid``
is low, and the outputs hold their values while ``pool_pipe_en`` is low.

Half 1 of an FP32 chunk c exists only where element 64c + 32 lies below D,
which is the lane mask ``pool_lane_mask`` of ``fsh_pkg``. Whenever
``rob_deq_valid`` is high, in stalled cycles too, the piece must be legal:
its format one of the seven table formats, its chunk below ceil(D/64) and,
for FP32 half 1, that half present. The dequantizer checker asserts this in
every cycle.

Pooling unit
============

Weighted term
-------------

In weighted-sum mode a piece with rows enters the weight multiplier and
forms ``fp32(w * v)``. Pieces of other modes, and empty pieces, pass a
delay line of the same depth.

Accumulators and the adder loop
-------------------------------

The unit holds ``NUM_ACC`` accumulators of 64 FP32 lanes. A piece adds into
the lanes of its chunk, or of its half for FP32, of accumulator ``acc``,
which the reorder buffer allocated. Each of the 64 lanes has one
``fsh_fp32_add``. Its first operand is the accumulator lane and its second
the term. The sum is written back when the piece leaves the loop,
``FP_ADD_STAGES`` enabled edges later.

Two pieces into the same lanes of one accumulator must reach the pool input
at least ``FP_ADD_STAGES`` enabled cycles apart. At exactly that spacing the
later piece takes the earlier sum from the adder output, in the cycle before
it is written back.

The first row of a bag adds -0.0 to its term instead of the accumulator.
This returns every value exactly, -0.0 included, so the accumulator starts
as ``t_0`` with no extra stage.

Each accumulator also keeps a poison flag, an error code and a flag that
one last-row half of an FP32 chunk has left. Every piece with rows sets the
poison flag when it is poisoned and keeps the lowest non-zero error code.
The piece that finishes the chunk clears all three as it is written back.

Chunk completion
----------------

A chunk is complete when the piece of the bag's last row leaves the loop.
An FP32 chunk with two halves is complete when the second of its two
last-row pieces leaves, in either order. An FP32 chunk with only half 0
below D completes with that half. An empty piece completes its chunk at
once and touches no accumulator.

The finished chunk is captured at the same edge at which its last piece is
written back. The lanes of that piece come from the adder output and the
other lanes, for example the half of an FP32 chunk that left earlier, from
the accumulator. Together with the chunk's poison flag and error code, the
capture register holds everything that is needed later, so the next bag can
write the accumulator from the following enabled cycle on.

In mean mode the capture register feeds the weight multiplier with ``r`` in
the next enabled cycle. In other modes the captured chunk is rounded to
BF16 and passes a hold line of the same depth as the multiplier.

The multiplier operands are selected by flops that are loaded at the same
enabled edge as the capture register, so the select adds no stage. Every
lane holds its own copy of the mean select, which picks its first operand.
Every group of eight lanes holds a copy of ``r`` and, with the select copy of
its first lane, takes either that ``r`` or the weight of the entering piece
as the second operand. No copy drives more than eight multipliers, and the
weight from the dequantizer drives one multiplexer a group. The pooling
checker asserts that every copy of the select and of ``r`` equals the first.

Output
------

``FP_MUL_STAGES`` enabled edges after the capture, the output stage takes
the product rounded to BF16 with ``fsh_fp32_to_bf16`` in mean mode, or the
end of the hold line otherwise. The result is registered in
``pool_spad_vec``.

=====================  ======================================================
Field                  Value
=====================  ======================================================
``meta``, ``feature``  from the pieces
``chunk``              chunk number c
``last_chunk``         set when c = C - 1, where C = ceil(D/64)
``poison``             any piece of the chunk poisoned, or the empty bag
                       poisoned
``err``                lowest non-zero error code of the chunk's pieces
``data``               BF16 sum for lanes below D, 0x7FC0 when poisoned,
                       +0.0 for an empty bag, +0.0 in every lane at or
                       above D
=====================  ======================================================

Chunks of one bag leave in chunk order when the reorder buffer releases the
pieces of the last row in chunk order, as the scratchpad requires.

Accumulator reuse
-----------------

The reorder buffer can give an accumulator to the next bag as soon as the
bag's last piece into it has been released. There is no free signal from
the pooling unit. The next bag's pieces keep the spacing rule above, also
its first row, and they leave the loop after the finishing piece, so the
chunk is captured before anything of it is overwritten. Note that the chunk
state is kept per accumulator, which means that an FP32 chunk holds its
accumulator until both halves of its last row have been released, even when
the next bag would use only the other half.

The mean multiply takes the weight multiplier in the enabled cycle after
the capture, ``FP_MUL_STAGES + FP_ADD_STAGES + 1`` (8) enabled cycles after
the piece that finishes a mean chunk entered the pool. The reorder buffer
must never release a weighted-sum piece with rows exactly that many enabled
cycles after such a piece. Keeping mean and weighted-sum bags from holding
accumulators at the same time does not cover this, because an accumulator
is returned when its last piece is released, before the chunk reaches the
multiplier. Empty pieces never use the multiplier. The pooling checker
asserts that the two never meet.

Common enable
=============

``pool_pipe_en`` is the inverse of the skid register's valid flop, so its
buffer tree to every lane of the release register, the dequantizer and the
pooling unit has the whole cycle.

* While the output register holds a chunk that the scratchpad does not
  accept, the chunk that leaves the pipeline in that cycle is placed in the
  skid register, and ``pool_pipe_en`` is low from the next cycle until the
  output register takes the skid chunk.
* While ``pool_pipe_en`` is low, every register of the release register,
  the dequantizer and the pooling unit keeps its value, including the
  accumulators and the stages inside the floating-point primitives.
* ``spad_pool_ready`` only selects the load of the output and skid
  registers. A stream of chunks therefore leaves at one per cycle while
  ``spad_pool_ready`` stays high, and a stall costs the pipeline no cycle.

The enable is one gate after the ``pool_spad_valid`` flop and
``spad_pool_ready``. The scratchpad must drive ``spad_pool_ready`` from a few
gates after its own flops, so that most of the 2.5 ns cycle is left for the
buffer tree that carries the enable to every flop of the pipeline.

Resources
=========

=================================  ========================================
Item                               Count
=================================  ========================================
``fsh_fp32_u8_mul``                64 in the dequantizer
``fsh_fp32_mul``                   64 in the pool
``fsh_fp32_add``                   64 in the dequantizer, 64 in the pool
``fsh_fp32_to_bf16``               64 for the hold line, 64 for the output
Accumulator flops                  4 x 64 x 32
Plain-term delay flops             ``FP_MUL_STAGES`` x 64 x 32
Capture flops                      64 x 32
Mean select copies                 64
Reciprocal copies                  8 x 32
BF16 hold flops                    ``FP_MUL_STAGES`` x 64 x 16
=================================  ========================================

Verification
============

``make test-pool`` builds the dequantizer and the pooling unit with their
checkers, writes the vectors of two seeds with ``pool_ref.py`` and runs the
testbench on each. The testbench plays the release register. It admits bags
in order when enough accumulators are free and no bag of the other
multiplier mode holds any, and releases their pieces round robin at the
minimum spacing or later, with random gaps. An accumulator is free again
once the bag's last piece into it has been released, and the next bag is
admitted in the same cycle, so accumulators pass from bag to bag at the
minimum spacing. Weighted-sum pieces skip the multiplier cycle of every
finished mean chunk. ``spad_pool_ready`` follows random and bursty
patterns. Every dequantized piece is compared lane by lane with the
converted row, and every chunk with the reference. The testbench is also
built at LANES 2 and run on the first seed, where the built lanes must
match the reference and every other lane must be zero.

The reference model computes, in NumPy float32, the dequantized values
(FP8 rows widened by ml_dtypes), the weighted terms, the sums in index-list
order and the mean, rounds with ml_dtypes BF16 and replaces every NaN by the
canonical one. It draws all seven table formats.

================  ==========================================================
Phase             Contents
================  ==========================================================
corners           every FP16 and BF16 encoding, INT8 and INT4 values 0 to
                  255 and 0 to 15 under special scales and biases, FP32
                  special values, every FP8 code of both encodings in
                  every mode, the FP8 NaN codes, E5M2 +inf and -inf in one
                  element, zero weights on E5M2 infinities, and -0.0 rows
                  in every format and mode
sweep             every D from 16 to 256 in steps of 16 in sum, mean and
                  weighted-sum mode, all seven formats in every job, dense
                  feature 0 as a one-row sum bag, empty and poisoned bags
random            80 jobs of random D, mode, features, formats and bag
                  lengths, weighted to small D
================  ==========================================================

The testbench fails unless it has seen each of the following:

* four bags interleaved at D up to 64, and two at D up to 128
* pieces at exactly the minimum spacing, and stalls of the common enable
* an accumulator passed to the next bag at exactly the minimum spacing from
  a sum, a mean and a weighted-sum bag, and twice in a row
* an FP32 first row into one half fewer than ``FP_ADD_STAGES`` cycles after
  the previous bag's last piece into the other half
* the two last-row halves of an FP32 chunk with other pieces between them
* a weighted-sum piece one cycle before or after the multiplier cycle of a
  mean chunk
* poisoned bags, empty bags in every mode, and every granule in every format
* chunks with rows and without poison of every format in every mode, whose
  counts it prints per format

=====================  ======================================================
Checker                Assertions
=====================  ======================================================
``fsh_deq_chk``        fixed depth of valid and control, hold while the
                       enable is low, legal format, chunk and half, canonical
                       NaN only
``fsh_pool_chk``       enable equation, output held while stalled, loop
                       spacing per accumulator half, shared multiplier,
                       rows only into lanes their bag loaded, no first row
                       written into an accumulator whose previous chunk
                       has not finished, capture exactly when a chunk
                       finishes, last chunk of a bag written last
=====================  ======================================================
