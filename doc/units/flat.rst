===============================
Flatten unit and output buffer
===============================

The flatten unit (``fsh_flat``) takes the tile rows of the interaction array
and writes every result at its position in the sample's output row. The row
is kept in one of two output-buffer slots until the output writer has read
it out. The slots hold FP32 elements, and the read path rounds them to BF16
when the job asks for BF16 output.

Each slot is 16 lanes of 256 x 32-bit single-port RAM (``fsh_ram_sp``).
Element e of the row is in lane e mod 16 at address e / 16, so any run of up
to 16 consecutive elements lands in 16 different lanes and is written in one
cycle. A buffer line is one address across the 16 lanes, which is one FP32
write beat. The largest row, 256 + 2,016 elements, takes 142 lines.

Ports
=====

=========================  =====  ================  ============================================
Port                       Dir    Width             Description
=========================  =====  ================  ============================================
``clk``                    in     1
``rst_n``                  in     1                 asynchronous reset of the control state
``spad_ia_start_valid``    in     1                 start gate fired, reserve a slot
``spad_ia_start``          in     ``sample_t``      only ``meta`` is used
``flat_spad_slot_free``    out    1                 level from a flop, next slot in order is free
``ia_flat_start_valid``    in     1                 the sample's stream starts
``ia_flat_start``          in     ``sample_t``      compared with the reservation by the checker
``ia_flat_row_valid``      in     1                 tile row, no ready
``ia_flat_row_feature``    in     ``FEAT_W``        feature i
``ia_flat_row_col``        in     ``FEAT_W``        feature j of lane 0
``ia_flat_row_mask``       in     N                 lanes holding a pair
``ia_flat_row_data``       in     32N               lane l in bits 32l to 32l + 31
``ia_flat_dense_valid``    in     1                 dense element, no ready
``ia_flat_dense_index``    in     8                 element k
``ia_flat_dense_data``     in     16                BF16 value
``ia_flat_done_valid``     in     1                 the sample's final status
``ia_flat_done``           in     ``sstat_t``
``flat_ow_sample_valid``   out    1                 finished sample, held until taken
``ow_flat_sample_ready``   in     1
``flat_ow_sample``         out    ``osample_t``     slot, start meta, final status
``ow_flat_rd_valid``       in     1                 beat read, no ready
``ow_flat_rd_slot``        in     1
``ow_flat_rd_beat``        in     ``OUT_BEAT_W``
``flat_ow_rd_valid``       out    1                 ``FLAT_RD_LAT`` cycles after the read
``flat_ow_rd_data``        out    512               byte k in bits 8k + 7 to 8k
``ow_flat_free_valid``     in     1                 the slot has been read out
``ow_flat_free_slot``      in     1
=========================  =====  ================  ============================================

N is ``ARRAY_N``. ``D_MAX`` and ``F_MAX`` are checked against the slot size
at elaboration.

Slots
=====

Slots are given to samples in start order, alternately. In the cycle the
start gate fires, the next slot in order is reserved for the sample and its
meta is stored. ``flat_spad_slot_free`` is high while that next slot is
neither reserved nor waiting to be freed, so a new sample can start only
into a slot that has been read out. The slot stays reserved until
``ow_flat_free_valid`` names it.

The three input streams carry no sample number, so each is matched to
samples by order:

* tile rows and the done token belong to the oldest sample that has not had
  its done token,
* dense elements belong to the sample whose stream start came last.

The done token must come in or after the cycle of the sample's last row and
before the next sample's first row. The interaction array sends it in the
cycle of the last row.

Writes
======

Pair (i, j) is element P0 + i x F - i(i+1)/2 + (j - i - 1), with P0 = D for
dense-first rows and 0 otherwise. The unit computes the position of lane 0
of a row as P0 + i x F - (i+1)(i+2)/2 + j0, where j0 is
``ia_flat_row_col``, and lane l of the row is that value plus l. The value
is -1 for the first row of a sample, a lane that is always masked, so the
arithmetic wraps modulo 4,096.

===========  ====================================================================
Stage        Work
===========  ====================================================================
row cycle    product i x F, triangular number from a constant table, sum,
             dense element widened to FP32
stage 1      rotate the row onto the 16 lanes, lane addresses, select the slot
stage 2      RAM inputs from flops, write
===========  ====================================================================

Every unmasked lane is written exactly ``FLAT_WR_DELAY`` = 2 cycles after
its tile row. A dense element k of a dense-first sample takes the same path
and is written at element k, widened to FP32 with a canonical NaN, 2 cycles
after ``ia_flat_dense_valid``. Dense elements of other samples are dropped.
Dense elements of one sample can be written in the same cycle as the tile
rows of the sample before it, because they go to the other slot.

The done token passes through the same two stages. In the cycle of the
sample's last write the sample enters a two-entry hand-over queue, and it is
offered to the writer from the next cycle.

Reads
=====

The writer reads a handed-over slot one beat at a time. A beat is one line
for FP32 rows and two lines for BF16 rows, because a BF16 beat holds 32
elements. Elements at or beyond the row length E read as zero, so the
padding up to the pitch is written as zero.

=========  ==================================================================
Cycle      Read of beat b, requested in cycle u
=========  ==================================================================
u          request, RAM inputs set up
u + 1      line b (FP32) or line 2b (BF16) read
u + 2      line masked to the row length, BF16 rounding, held; line 2b + 1
           read for BF16
u + 3      second line masked and rounded, beat assembled
u + 4      ``flat_ow_rd_valid`` with the beat
=========  ==================================================================

``FLAT_RD_LAT`` is 4 for both formats. A BF16 row is rounded to nearest even
with the canonical NaN (``fsh_fp32_to_bf16``) and element e of the beat is
in bits 16e to 16e + 15. Because a BF16 read holds the RAM for two cycles,
the writer must not read in the cycle after a BF16 read. Reads are accepted
only from a slot that has been handed over and not yet freed, and the
writer frees a slot only after the response of its last beat.

Verification
============

``make test-flat`` builds one testbench with three instances of the unit
(N = 16 with ``D_MAX`` 256 and ``F_MAX`` 64, N = 8 with 128 and 32, N = 2
with 32 and 12) and runs them together. ``flat_vectors.py`` writes the
samples of each instance: F from 2 to ``F_MAX`` with the edge values 2, 3,
N, N + 1, 2N + 1, ``F_MAX`` - 1 and ``F_MAX``, D at 16 and ``D_MAX`` and
random, dense-first and BF16 output in all four combinations. Pair values
mix ordinary values, exact rounding ties, NaN with payloads, infinities,
subnormals and values that round to infinity. The expected beats come from
NumPy and ml-dtypes, and the rounding is cross-checked against a bit-level
formula.

The testbench plays the sequencer: tiles in the specified order, D cycles
each and back to back across samples, rows after a fixed pipeline delay,
the dense copy in the first tile, and the done token up to two cycles after
the last row. It plays the writer with random hand-over stalls, reads in
random order from both slots and random frees. It checks in every cycle the
slot-free level against a model and the exact set of RAM writes, with
address and data, ``FLAT_WR_DELAY`` cycles after each row and dense
element. It checks every read beat against the expected row, the hand-over
order, meta and status, and that no sample is handed over before its last
write. The run fails unless a closed gate, a hand-over stall, reads of both
slots and a late done token were all seen.

================  ============================================================
Checker           Assertions
================  ============================================================
``fsh_flat_chk``  quiet outputs in reset, start only into a free slot, free
                  only after hand-over, streams only into a filling slot,
                  stream start matching the reservation, one access per RAM
                  and cycle, row writes exactly ``FLAT_WR_DELAY`` cycles
                  after the row, reads only from a handed-over slot, no read
                  after a BF16 read, read latency, hand-over room, order and
                  hold
================  ============================================================
