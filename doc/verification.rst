============
Verification
============

Feshie-EMB is verified in simulation with Verilator. Every unit has its own
testbench, and the top-level testbench runs whole jobs through ``fsh_top``
against the reference model, which is written from the interface
specification. Every output byte and every completion entry must match the
model bit for bit. The assertions of each unit sit in a checker module that
is bound to the unit (``fsh_pool_chk`` to ``fsh_pool`` and so on), so they
run in the unit test and in every top-level test alike. The same checkers
hold the cover points of this plan.

Coverage is measured on the same tests, with the same seeds, so a coverage
run is a normal test run with instrumented builds.

Interaction latency
===================

Every latency check uses the formula of the interface specification
(Feshie-EMB interface, section Interaction timing) with the specification's
K, which ``spec_latency_k(N)`` in ``dv/spec/fsh_spec_pkg.sv`` returns. The
design's own sum of pipeline depths, ``ia_latency_k(N)`` in ``fsh_pkg``, is
only compared with it. When the two differ, or when the array size has no
figure in the specification, the build of ``tb_ia``, ``tb_flat`` and
``tb_top`` stops at elaboration with an error that names both values.

===========  ===================================================================
Testbench    Cycle compared with the formula
===========  ===================================================================
``tb_ia``    the done token of each sample, counted from its start token, plus
             ``FLAT_WR_DELAY`` for the flatten unit that the testbench lacks
``tb_flat``  the last tile-row write of each sample into the output buffer,
             counted from the cycle before the array's first step
``tb_top``   the last tile-row write of each sample into the output buffer,
             counted from the write that completes the sample in the scratchpad
===========  ===================================================================

``tb_flat`` drives its tile rows ``FLAT_WR_DELAY`` cycles ahead of the write
that the formula asks for, because it plays the array. When ``tb_top`` is
built with a netlist of ``fsh_flat``, the buffer's write enables cannot be
seen, so the monitor takes the write ``FLAT_WR_DELAY`` cycles after the tile
row.

Check against a changed K
-------------------------

As deliberate test bugs, one copy of the RTL was given one more output
register stage in ``fsh_ia_out`` with ``IA_OUT_STAGES`` raised from 1 to 2,
which the testbenches of the previous revision still passed, and a second
copy only the raised constant. On both copies, ``make test-ia`` and ``make
test-top-case/small/latency_every_f_n8`` failed at elaboration with "the
design's K is 43 for N = 16, the specification's K is 42" from ``tb_ia`` and
"the design's K is 35 for N = 8, the specification's K is 34" from the
latency monitor. With the elaboration checks also removed from the first
copy's testbenches, ``make test-ia`` found every sample one cycle late
("latency 67, expected 66" at F = 10, D = 16) and the top-level case found
samples "still writing 1 cycles after the formula".

Running coverage
================

===============================  ==================================================
Command                          What it does
===============================  ==================================================
``make test COVERAGE=1``         runs every test group with coverage builds, each
                                 run writing its own coverage file under
                                 ``$(BUILD)/cov/dat``
``make coverage-report``         merges the coverage files and prints the figures
                                 and the cover points
``make coverage``                clears old coverage files, then runs both of the
                                 above and fails when either fails
===============================  ==================================================

The continuous integration script runs its test stage as
``make coverage-clean test COVERAGE=1`` and then ``make coverage-report`` as
the coverage stage, so the tests and the coverage figures come from one pass.

``COVERAGE=1`` adds ``--coverage-line --coverage-user`` to the Verilator
flags and ``+verilator+coverage+file+`` with a new file name to every
simulation run. Each testbench is built once for a run, so you should not
mix coverage and plain runs in one build folder. Testbenches that are
kept as file targets (the floating-point and index fetch tests) and the
shared ``tb_top`` builds are rebuilt when the Verilator flags change.

The three ``tb_top`` builds named in ``COV_TOP_BUILDS`` (all of them unless
you set it) are instrumented, and the measurements run on the instrumented
default and small builds. The top level on the macro models runs on a plain build of
its own and is not counted. The macro branches of the RAM wrappers are
reached by ``test-macros``.

The coverage file of a run is created empty before the run starts and is
written by the simulator when the run ends with ``$finish``. A run that
fails with ``$fatal``, crashes or is stopped by its time-out leaves the file
empty, and the report then fails, so a failing test never reports coverage.

The report uses ``verilator_coverage --write`` to merge the files into
``$(BUILD)/cov/merged.dat`` and ``verilator_coverage --annotate`` to write
annotated sources to ``$(BUILD)/cov/annotated``, where you can read every
missed point. It writes the full list of cover points and missed lines to
``$(BUILD)/cov/report.txt``.

What is counted
===============

Only the RTL files in ``rtl/`` are counted. Testbenches, checkers and the
reference model are not. A point that several instances or builds share is
counted once and is hit when any of them hits it.

Line coverage
  A source line counts when a Verilator line or branch point lists it, and
  it is hit when any such point was hit. These are the lines of the lcov
  export of ``verilator_coverage``.

Branch coverage
  Every outcome of a decision counts once: the ``if`` and ``else`` of every
  ``if`` statement (Verilator's branch points), the outcomes of an
  ``if``-``else if`` chain and every ``case`` item (which Verilator files as
  line points) and both outcomes of a conditional operator in procedural
  code.

Cover points
  The ``cover property`` statements and covergroup bins of the checkers.
  Every one of them must be hit, and every one must be named in the table
  of this plan.

Figures are given per unit, with the primitives, the floating-point
operators, the packages and ``fsh_top`` as units of their own.

=======  ===================================================================
Unit     RTL files
=======  ===================================================================
cmd      ``fsh_cmd``, ``fsh_cmd_regs``, ``fsh_cmd_fetch``
idx      ``fsh_idx`` and every ``fsh_idx_*`` file except the packages
issue    ``fsh_issue``
rob      ``fsh_rob``, ``fsh_rob_rport``, ``fsh_rob_bagq``, ``fsh_rob_win``
deq      ``fsh_deq``
pool     ``fsh_pool``
spad     ``fsh_spad``
ia       ``fsh_ia`` and every ``fsh_ia_*`` file
flat     ``fsh_flat``
ow       ``fsh_ow``
top      ``fsh_top``
fp       the floating-point operators and conversions
prims    FIFO, skid buffer, arbiter, reset synchronizer, RAM wrappers, SECDED
pkg      the packages
=======  ===================================================================

The target is at least 90% of the lines and 90% of the branches of every
unit and of the total. The packages are reported but not held to it, and
their points are left out of the total. Since the testbenches keep every
module out of line, Verilator instruments the package functions, and their
points are shared by every caller. Some of these functions run only at
elaboration (``ia_latency_k``), and Verilator 5.052 does not count a case
item or an ``if`` branch that ends in ``return``: the four case items of
``row_payload_bytes`` read zero in a run where the function itself counted
over 10,000 calls. The lines of the calling units are held to the target. The report fails when a unit or the total is below
90%, when a cover point is not hit, when a coverage file is missing, empty
or cannot be parsed, or when an exclusion matches no point.

Exclusions
----------

A point that no test can reach by design is excluded in
``dv/cov/exclusions.tsv``, one line per file and line range, each with its
reason. The report removes these lines and branch points when it counts.
Verilator's ``coverage_off`` comments would have to be written into the
RTL, so the exclusions are kept out of it and applied in the report step.

Test plan
=========

The tables below list the cover points by the case they stand for. Each
point is written in the checker of the unit where the event can be seen, or
in the port checkers (``fsh_axi_rd_chk``, ``fsh_axi_wr_chk``) for events at
the ports. The last column names the test groups, and for the directed
top-level test the cases, whose runs hit the point in the coverage run
recorded below.

Corner cases of the specification
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 14 36 22

   * - Cover point
     - Checker
     - Event
     - Hit by
   * - ``c_pool_empty_mean``
     - pool
     - a piece of an empty bag enters the pooling unit in mean mode
     - ``test-pool``, ``test-top``, ``test-top-directed`` (``empty_bag_mean``, ``quantized``), ``test-top-grad``
   * - ``c_idx_empty_bag``
     - idx
     - a bag token with no rows and no poison leaves the index fetch
     - ``test-idx``, ``test-top``, ``test-top-directed`` (``empty_bag_mean``, ``ecc_inject`` and 5 more), ``test-top-grad``
   * - ``c_idx_index_eq_rows``
     - idx_row
     - an index equal to the table's row count is range-checked
     - ``test-idx``, ``test-top``, ``test-top-directed`` (``empty_bag_mean``, ``first_error_order``), ``test-top-grad``
   * - ``c_idx_index_negative``
     - idx_row
     - a negative index is range-checked
     - ``test-idx``, ``test-top``, ``test-top-grad``
   * - ``c_rob_err_last_row_after_next``
     - rob
     - the last row of a bag completes with a read error after every row of
       the next bag with rows has completed
     - ``test-rob``, ``test-top-directed`` (``slverr_last_row``, ``first_error_order``)
   * - ``c_ia_start_f2``
     - ia
     - a sample with F = 2 starts
     - ``test-ia``, ``test-top``, ``test-top-directed`` (``ecc_clean``, ``starve_d16`` and 22 more), ``test-top-grad``
   * - ``c_ia_start_f_not_multiple``
     - ia
     - a sample with F above N and F mod N of 2 or more starts
     - ``test-ia``, ``test-top``, ``test-top-directed`` (``f_not_multiple_n8``, ``latency_every_f_mid`` and 5 more), ``test-top-grad``
   * - ``c_rd_reset_outstanding``
     - axi_rd
     - ``rst_n`` is asserted while a read burst has not returned its last beat
     - ``test-top``, ``test-top-directed`` (``reset_mid_traffic``, ``hot_reset``), ``test-top-grad``
   * - ``c_wr_reset_outstanding``
     - axi_wr
     - ``rst_n`` is asserted while a write burst waits for its response
     - ``test-top``, ``test-top-directed`` (``reset_mid_traffic``, ``cq_full_reset`` and 2 more), ``test-top-grad``
   * - ``c_rob_stray``
     - rob
     - an R beat with no burst outstanding is dropped and flagged
     - ``test-rob``, ``test-top-directed`` (``stray_after_reset``, ``reset_mid_traffic`` and 1 more)
   * - ``c_ow_stray``
     - ow
     - a B response with no write waiting is dropped and flagged
     - ``test-ow``, ``test-top-directed`` (``stray_after_reset``, ``reset_mid_traffic`` and 2 more)

Design review cases
-------------------

Every finding of the design review of release 1.0 has at least one point.
The finding is named by its failing case. The two findings on the FP8
tables have no cover point. They are covered by the directed cases, unit
tests and assertions that the design review names for them, which are
described under the test groups below.

.. list-table::
   :header-rows: 1
   :widths: 28 14 36 22

   * - Cover point
     - Checker
     - Event
     - Hit by
   * - ``c_win_wait_slot``
     - rob_win
     - starvation at F = 2: the bag at the head of the window waits because
       its sample owns no scratchpad slot
     - ``test-rob``, ``test-rob_gather``, ``test-top``, ``test-top-directed`` (``starve_d16``, ``back_to_back_tables`` and 41 more), ``test-top-grad``, ``test-measure``
   * - ``c_pool_min_spacing_bf16_d128``
     - pool
     - BF16 at D = 128: a piece enters an accumulator half exactly
       ``FP_ADD_STAGES`` enabled cycles after the previous one
     - ``test-pool``, ``test-top``, ``test-top-directed`` (``back_to_back_tables``, ``fp8_all_formats`` and 1 more), ``test-top-grad``, ``test-measure``
   * - ``c_ia_rd_masked``
     - ia
     - F = 2 after reset: a scratchpad read leaves out the features at or
       above F
     - ``test-ia``, ``test-top``, ``test-top-directed`` (``ecc_clean``, ``bf16_d80_unaligned`` and 48 more), ``test-top-grad``, ``test-measure``, ``test-measure-hot``
   * - ``c_ia_start_f_mod_n_1``
     - ia
     - F = 17 at N = 16: a sample with F above N and F mod N = 1 starts, so
       the last diagonal tile is skipped
     - ``test-ia``, ``test-top``, ``test-top-directed`` (``f_not_multiple_n8``, ``f_not_multiple_n16`` and 5 more), ``test-top-grad``, ``test-measure-hot``
   * - ``c_ow_reject_behind_b``
     - ow
     - a rejected job ends while writes of an earlier job wait for their
       responses
     - ``test-ow``, ``test-top``, ``test-top-directed`` (``desc_err_behind_held_b``, ``cycle_stamps`` and 1 more), ``test-top-grad``
   * - ``c_spad_start_next_job``
     - spad
     - the first sample of a job starts behind the last sample of the
       previous job
     - ``test-spad``, ``test-top``, ``test-top-directed`` (``back_to_back_tables``, ``cq_full`` and 40 more), ``test-top-grad``
   * - ``c_cmd_table_load_overlap``
     - cmd
     - back-to-back jobs: a table array is loaded into one half of the table
       RAM while the job in the other half runs
     - ``test-cmd``, ``test-top``, ``test-top-directed`` (``back_to_back_tables``, ``bf16_d80_unaligned`` and 28 more), ``test-top-grad``
   * - ``c_rob_two_ports_done``
     - rob
     - both read ports complete a row in one cycle while the issuer
       allocates and release reads a piece
     - ``test-rob``, ``test-rob_gather``, ``test-top``, ``test-top-directed`` (``back_to_back_tables``, ``bf16_d80_unaligned`` and 12 more), ``test-top-grad``, ``test-measure``
   * - ``c_cmd_cq_reserved``
     - cmd
     - jobs in flight and completion entries together fill the completion
       queue, so no descriptor is fetched
     - ``test-cmd``, ``test-top-directed`` (``cq_full``, ``cq_full_reset``)
   * - ``c_idx_offset_decreasing``
     - idx
     - a bag's offsets decrease
     - ``test-idx``, ``test-top``, ``test-top-directed`` (``empty_bag_mean``), ``test-top-grad``
   * - ``c_win_final_held``
     - rob_win
     - F = 2, D = 64: the piece that completes a sample is held until the
       earlier samples are written
     - ``test-rob``, ``test-top``, ``test-top-directed`` (``long_bag_first_d64``, ``desc_err_behind_held_b`` and 37 more), ``test-top-grad``
   * - ``c_win_wait_mean_behind_wsum``
     - rob_win
     - a mean bag waits for a weighted-sum bag to leave the accumulators
     - ``test-rob``
   * - ``c_win_wait_wsum_behind_mean``
     - rob_win
     - a weighted-sum bag waits for a mean bag to leave the accumulators
     - ``test-rob``
   * - ``c_win_wait_mult_drain``
     - rob_win
     - a weighted-sum bag waits for the mean multiply to drain
     - ``test-rob``, ``test-top-directed`` (``hot_pin_mixed``)
   * - ``c_win_wait_acc_d_change``
     - rob_win
     - D changes between jobs: a bag waits for accumulators and needs a
       different number of them than the bag admitted before it
     - ``test-rob``
   * - ``c_idx_offset_rd_err``
     - idx
     - an offset read returns SLVERR or DECERR
     - ``test-idx``, ``test-top``, ``test-top-directed`` (``offset_decerr``), ``test-top-grad``
   * - ``c_win_three_beats_bf16_d80``
     - rob_win
     - BF16 at D = 80: a released piece reads three beats
     - ``test-rob``, ``test-top-directed`` (``bf16_d80_unaligned``)
   * - ``c_rob_rd_err_after_later_range``
     - rob
     - a piece with a read error is released after a piece with an index
       range error of the next sample
     - ``test-rob``, ``test-top``, ``test-top-directed`` (``first_error_order``), ``test-top-grad``

Formats, modes and errors
-------------------------

``cg_pool_format_mode`` samples every piece with rows that enters the
pooling unit. It has a bin for each of the seven table formats, each of the
three pooling modes and each of their 21 pairs. The FP8 bins
(``fp8_e4m3``, ``fp8_e5m2`` and their six pairs) have a row of their own in
the table below.

``cg_cmd_errors`` samples every job end that reaches the command processor
and has one bin for every error code set in the job's error bits.

.. list-table::
   :header-rows: 1
   :widths: 28 14 36 22

   * - Cover point
     - Checker
     - Event
     - Hit by
   * - ``cg_pool_format_mode``
     - pool
     - every format of release 1.0 with every pooling mode
     - ``test-pool``, ``test-top``, ``test-top-directed`` (``quantized``, ``mean_then_weighted`` and 49 more), ``test-top-grad``, ``test-measure``, ``test-measure-hot``
   * - ``cg_pool_format_mode``, FP8 bins
     - pool
     - FP8 E4M3 and E5M2 with every pooling mode
     - ``test-pool``, ``test-top``, ``test-top-directed`` (``fp8_specials``,
       ``fp8_all_formats`` and 8 more), ``test-top-grad``, ``test-measure``.
       ``test-pool`` also fails unless both FP8 formats reach the unit in
       every mode.
   * - ``cg_cmd_errors``
     - cmd
     - every error code in a job end
     - ``test-cmd``, ``test-top``, ``test-top-directed`` (``desc_err_behind_held_b``, ``first_error_order`` and 12 more), ``test-top-grad``
   * - ``c_idx_offset_out_of_range``
     - idx
     - an offset is negative or at or above 2^32
     - ``test-idx``, ``test-top``, ``test-top-grad``
   * - ``c_idx_index_rd_err``
     - idx_row
     - an index comes from a failed read
     - ``test-idx``, ``test-top``, ``test-top-grad``
   * - ``c_idx_weight_rd_err``
     - idx_row
     - a weight comes from a failed read
     - ``test-idx``, ``test-top-grad``
   * - ``c_spad_ecc_ue``
     - spad
     - a scratchpad read finds a double-bit error
     - ``test-spad``, ``test-top-directed`` (``ecc_inject``, ``counter_clear_ue``)

Bursts, queues and slots
------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 14 36 22

   * - Cover point
     - Checker
     - Event
     - Hit by
   * - ``c_issue_page_split``
     - issue
     - a row that crosses a 4 KB boundary is read as two bursts
     - ``test-rob``, ``test-top``, ``test-top-directed`` (``bf16_d80_unaligned``, ``back_to_back_tables`` and 25 more), ``test-top-grad``, ``test-measure``
   * - ``c_ow_page_split``
     - ow
     - a write burst is cut short at a 4 KB boundary
     - ``test-ow``, ``test-top``, ``test-top-directed`` (``desc_err_behind_held_b``, ``latency_every_f_n8`` and 5 more), ``test-top-grad``, ``test-measure``, ``test-measure-hot``
   * - ``c_cmd_cq_full``
     - cmd
     - the completion queue holds 16 entries
     - ``test-cmd``, ``test-top-directed`` (``cq_full``, ``cq_full_reset``)
   * - ``c_cmd_jobs_max``
     - cmd
     - four jobs are in flight
     - ``test-cmd``, ``test-top``, ``test-top-directed`` (``cq_full``, ``cq_full_reset`` and 13 more), ``test-top-grad``
   * - ``c_ow_b_wait_max``
     - ow
     - 32 write bursts wait for their responses
     - ``test-ow``, ``test-top-directed`` (``desc_err_behind_held_b``), ``test-top-grad``
   * - ``c_spad_both_slots_busy``
     - spad
     - a vector is written into one scratchpad slot while the interaction
       array reads the other
     - ``test-spad``, ``test-top``, ``test-top-directed`` (``back_to_back_tables``, ``bf16_d80_unaligned`` and 46 more), ``test-top-grad``, ``test-measure``, ``test-measure-hot``
   * - ``c_flat_both_slots_busy``
     - flat
     - both output buffer slots hold a sample
     - ``test-flat``, ``test-top``, ``test-top-directed`` (``back_to_back_tables``, ``bf16_d80_unaligned`` and 46 more), ``test-top-grad``, ``test-measure``
   * - ``c_spad_gate_held_flat``
     - spad
     - the write that completes a sample is held because no output buffer
       slot is free
     - ``test-spad``, ``test-top``, ``test-top-directed`` (``cycle_stamps``, ``desc_err_behind_held_b`` and 38 more), ``test-top-grad``
   * - ``c_spad_gate_held_ia``
     - spad
     - the write that completes a sample is held because the sequencer is
       still busy
     - ``test-spad``, ``test-top``, ``test-top-directed`` (``back_to_back_tables``, ``bf16_d80_unaligned`` and 38 more), ``test-top-grad``, ``test-measure``

Interleaving in the pooling adders
----------------------------------

The adder loop is ``FP_ADD_STAGES`` (4) enabled cycles deep, and a bag uses
C = ceil(D/64) of the four accumulators. The points count the bags whose
pieces are in the adder loop at once, among pieces of one D class.

.. list-table::
   :header-rows: 1
   :widths: 28 14 36 22

   * - Cover point
     - Checker
     - Event
     - Hit by
   * - ``c_pool_interleave_d64``
     - pool
     - D up to 64: pieces of four bags in the loop
     - ``test-pool``, ``test-top``, ``test-top-directed`` (``quantized``, ``back_to_back_tables`` and 14 more), ``test-top-grad``, ``test-measure-hot``
   * - ``c_pool_interleave_d128``
     - pool
     - D from 80 to 128: pieces of two bags in the loop
     - ``test-pool``, ``test-top``, ``test-top-directed`` (``long_bag_first_d128``, ``back_to_back_tables`` and 6 more), ``test-top-grad``, ``test-measure``
   * - ``c_pool_interleave_d256``
     - pool
     - D above 128: three or more pieces of one bag in the loop
     - ``test-pool``, ``test-top``, ``test-top-directed`` (``d256_then_d64``, ``d64_then_d256`` and 8 more), ``test-top-grad``, ``test-measure``

Dequantizer lanes
-----------------

``make test-deq`` checks every lane of ``fsh_deq`` (64 lanes, with
``fsh_deq_chk`` bound) against values that ``deq_vectors.py`` computes with
NumPy and ml_dtypes from the Numerics section of the interface
specification. FP8 codes are widened by ml_dtypes (``float8_e4m3fn``,
``float8_e5m2``), and every NaN is made canonical in the expected values.
Before it writes any vectors, the generator decodes each of the 256 codes of
both FP8 encodings from its sign, exponent and mantissa fields with exact
rationals, and it stops when ml_dtypes gives another FP32 encoding for any
of them. It also rounds a sample of the finite quantized lanes (about 47,000
at full size and 4,900 in the ci share) with exact rationals and stops when
NumPy differs, and it stops when the host flushes subnormals.

The test builds the testbench once and runs it on two vector files, first
the FP8 codes and then the main vectors.

FP8 codes
~~~~~~~~~

``deq_vectors.py --fp8-codes`` writes 1,344 rows of each FP8 encoding, and
the testbench reads them with ``+fp8_codes``.

==================  ==========================================================
Rows                Contents
==================  ==========================================================
D = 64              1,024 rows. Row k holds code (k + l) mod 256 in lane l
                    and is placed at granule k / 256, so every code meets
                    every lane at each of the four granules once.
D = 256             256 rows with the codes rotated through all four chunks,
                    each chunk at a random granule
every D             4 rows of random codes at each D from 16 to 256, so last
                    chunks are partial
==================  ==========================================================

The run fails unless each encoding has had every code checked on every lane
at every granule (65,536 code, lane and granule triples) and no row of
another format was read. It prints the count of triples for each encoding,
and on a mismatch the codes that gave a wrong lane. The reset comes after
1,000 rows, and the run must also see stalls, bubbles, poisoned or empty
pieces and every granule of both encodings.

Main vectors
~~~~~~~~~~~~

The main vectors come in two sizes, which differ only in the number of
INT8 rows at D = 256 and INT4 rows. CI runs the ci share, and ``make
test-full`` (or ``make test-deq TEST_SIZE=full``) runs the full size.

==================  ==========================================================
Rows                Contents
==================  ==========================================================
INT8, D = 256       200,000 rows at full size and 20,000 in the ci share, each
                    a permutation of the 256 codes with its own scale and
                    bias. Half are rotations of one permutation, which put
                    every code on every lane, the rest are shuffled.
INT8, random D      2,000 rows of random codes, so last chunks are partial
INT4, random D      20,000 rows at full size and 2,000 in the ci share, of the
                    16 codes in turn, rotated by one code from row to row
FP16, BF16          every code once at D = 256, and random rows with special
                    codes at random D
FP32, random D      2,000 rows of special, subnormal and random values
FP8, random D       1,000 rows of each encoding, random codes with a fifth
                    of them drawn from the zeros, the smallest and largest
                    subnormals, the smallest normals, the largest finite
                    values, one, the E5M2 infinities and the NaN codes
==================  ==========================================================

Scales and biases are drawn from classes: special values (signed zeros,
infinities, quiet and signalling NaNs of either sign and with payloads, the
largest finite values, the smallest normals and subnormals), random
encodings, normals of moderate, tiny and huge exponent, subnormals, scales at
the overflow edge of ``scale * q`` and short mantissas. A share of the
biases is aimed at the product of one code of the row, to cancel it, to put
the sum exactly halfway between two FP32 values or to land near it. The
generator counts the quantized lanes whose product or sum is a tie or
overflows, and the NaN, infinite, subnormal, zero and negative zero
results, and it fails when any count is zero.

Testbench
~~~~~~~~~

The testbench plays the release register. The common enable and the input
valid change in stretches of 1,000 cycles between full rate, random stalls,
random bubbles and bursts. In a stalled cycle the input either holds or
shows a random legal piece of any of the seven formats, which the unit must
ignore. Every piece has a random granule, unless the vector file fixes it,
random bytes around it in the three beats and random control fields, and
float pieces carry a random scale and bias. Two percent of the pieces are
followed by a poisoned or empty copy. The testbench checks the following:

* every lane below D of the piece's chunk, or of its half for FP32, bit for
  bit
* the piece control, unchanged, ``DEQ_STAGES`` enabled edges after the piece
  was taken, and valid low when no piece is due
* the output held in every stalled cycle
* valid low at once when ``rst_n`` is asserted in mid-run with pieces in the
  pipeline (the lost pieces are sent again), after 50,000 rows at full size
  and 5,000 in the ci share (``+reset_row``)

The main run fails unless every INT8 and INT4 code has been checked on every
lane, every FP16 and BF16 code on some lane, rows of all seven formats were
read, every granule has been seen in every format, and stalls, bubbles,
poisoned or empty pieces and the reset have occurred. Lanes at or above D,
the other half of an FP32 piece and the lanes of poisoned and empty pieces
carry no meaning and are not compared.
The main run also prints how many FP8 codes, code and lane pairs and
triples its random rows reached, but it does not require them all.

The main vector file takes about 280 MB at full size and 35 MB in the ci
share. Both files are removed after a pass, so that they are kept only for a
failing run. The main run takes 1.1 million cycles at full size and 136,000
in the ci share. With coverage, ``make test-deq`` took 289 s of CPU time at
full size before the modules were kept out of line, and 51 s in the ci
share after. ``make test-deq TEST_SIZE=full`` without coverage took 65 s of
CPU time, and it passed.

Pooling unit
------------

``make test-pool`` draws both FP8 formats like the other five. The
reference ``pool_ref.py`` widens FP8 rows with ml_dtypes and replaces every
NaN by the canonical one. In the sweep phase every job has a table of each
of the seven formats, and in the random phase every table takes one of the
seven at random. The corners phase adds the following bags for FP8:

* for each encoding and mode, four rows at D = 256, each a permutation of
  the 256 codes
* the NaN codes (E4M3 0x7F and 0xFF, E5M2 0x7D to 0x7F and 0xFD to 0xFF)
  between zeros and subnormals at D = 64, in two-row bags in every mode,
  with weights 1.0 and -1.0 in weighted-sum mode
* rows of alternating E5M2 +inf and -inf added to their own reverse, so
  that +inf and -inf meet in every element, and two equal such rows with a
  row of ones between them, so that the infinities survive, in every mode
* weights of +0.0 and -0.0 on a row of E5M2 infinities
* rows of -0.0 in both encodings, with one and three rows in every mode

The testbench fails unless chunks of every format with rows and without
poison have reached the unit in every mode, and it prints those counts per
format. On seed 1, E4M3 gave 142, 172 and 145 such chunks in sum, mean and
weighted-sum mode, and E5M2 138, 176 and 133.

Index fetch
-----------

``make test-idx`` compares every row request field by field, so an FP8 row
is checked for its address from the pitch, its beat count and a clear
``sb_en``. Every suite prints the rows it compared for each format. The
``mixed`` suite draws the format of each table from all seven and has 25
jobs per seed, one of them of each format alone.

The ``fp8`` suite (model seed 10, simulator seed 20) has one job for each D
from 16 to 256. Each job has three tables of 64 rows at 4 KB-aligned bases,
in E4M3, E5M2 and INT8, and eight bags of eight lookups whose indices run
from 0 to 63 in turn, with 1% of them out of range. The rows then start at
every granule offset that their D allows, and wherever D divides 4 KB some
rows end exactly at a 4 KB boundary (index 31 at D = 128, index 63 at
D = 64). The run fails with fewer than 1,000 rows of either FP8 format
(``+fp8_rows_min=1000``). It compared 1,024 rows of each.

Reorder buffer
--------------

In ``make test-rob`` the mixed phase draws all seven formats. The split
phase has 24 samples that take in turn FP32 at D = 256, INT8 at D = 176,
and E4M3 and E5M2 at a random D from 32 to 256. Five rows of every FP8
sample cross a 4 KB page by a random number of granules, and the sixth ends
exactly at a page boundary below a failing beat. A read of that beat would
poison the row, which the testbench does not expect. The phase fails
unless some FP8 row crosses a page, and it prints how many do (60 on
seed 1). For every row without a scale and bias, FP8 included, each piece
must carry a scale and bias of zero. The run prints the FP8 pieces it
checked (1,942 on seed 1 of the two-port build).

Command processor
-----------------

In ``make test-cmd`` the table entries of valid jobs take formats 0 to 6
at random. The descriptor checks send format 7 and format 255 as faults,
each twice between valid jobs, and the random jobs draw them among the
other faults. The testbench's model of the rules rejects every format above
6 with ``DESC_INVALID``.

Reference model
---------------

``make test-model`` checks the model's FP8 handling against forms written
from the encoding definitions, not against ml_dtypes.

=======================  =====================================================
Check                    Contents
=======================  =====================================================
FP8 widening             every code of each encoding at every element position
                         of a D = 256 row, every shorter D reading only its
                         first D bytes, the NaN codes, and the largest finite
                         values, infinities, smallest and largest subnormals,
                         smallest normals, one and -0.0, bit for bit
NaN and infinity         each step on its own (0 x inf in a weight and in a
                         pair product, inf - inf in a sum, a mean and a pair's
                         partial sums, FP16, BF16, FP32 and INT8 NaN sources,
                         E4M3 0xFF, E5M2 0xFD) must give 0x7FC00000 only.
                         Whole jobs at D = 16 with E4M3 0xFF, E5M2 0xFD, E5M2
                         +inf and -inf in one element and a zero weight on
                         +inf must give the canonical NaN, and E5M2 +inf and
                         -inf with non-zero weights must stay infinite, in
                         every mode, in both output formats, in the pooled
                         element and in the pairs that meet it.
Seven formats            one job of all seven formats in each mode (sum at
                         D = 64 with INT64 lists, mean at D = 48 with BF16
                         output and the dense vector first, weighted sum at
                         D = 128 with a BF16 dense vector), pooled vectors
                         and output rows against scalar forms
FP8 row size             for each encoding and every D from 16 to 256, a bag
                         that reads the last row of a table ending exactly at
                         0x11000, with DECERR on the beat above, must complete
                         without an error and match the scalar form
Descriptor rules         table formats 7 and 255 are rejected
=======================  =====================================================

The onnxruntime cross-check runs the three seven-format jobs as well. Each
FP8 table enters the graph as an FP8 tensor (``FLOAT8E4M3FN``,
``FLOAT8E5M2``) and is cast to FP32 before the Gather. The check must also
find a wrong pooled element planted in the E4M3 feature and in the E5M2
feature. Jobs holding a value that is not finite are left out of the
cross-check.

Top level
---------

The random jobs of ``make test-top`` and ``make regress`` give every table
one of the seven formats with equal chance. A quarter of the FP8 tables that
hold their own rows draw all 256 codes, and the others draw finite codes.
A random fault on a table format writes a code from 7 to 255. The summary
of ``make regress`` counts the jobs with FP8 tables and the FP8 tables of
all 256 codes.

``make test-top-directed`` runs five FP8 cases on all three builds at full
size (``TEST_SIZE=full``). The ci share runs ``fp8_specials``, ``fp8_nan_review`` and
``fp8_all_formats`` on the default and mid builds only.
Jobs whose D lies above a build's ``D_MAX`` run only on the builds that
hold them.

=====================  ========================================================
Case                   Contents
=====================  ========================================================
``fp8_specials``       a table for each kind of row in both encodings (a NaN
                       in every other row, an E5M2 infinity in every other
                       row, the largest finite values, subnormals, -0.0 and
                       positive values) at D = 64 in every mode, at D = 16
                       with INT64 lists, BF16 output and a BF16 dense vector
                       first, at D = 128 in mean mode and at D = 256 in
                       weighted-sum mode
``fp8_nan_review``     the design review's NaN cases: E4M3 0xFF, E5M2 0xFD,
                       E5M2 +inf and -inf in one element, weights of +0.0 and
                       -0.0 on infinities and a zero weight on a whole row of
                       +inf, and every NaN code of both encodings, in every
                       mode
``fp8_4k_rows``        for every D from 16 to 256, tables at page offsets
                       0xFC0 and 0xF00 whose rows cross a 4 KB boundary, and
                       two tables that end exactly at a 4 KB boundary with
                       DECERR on the whole page above. Two more jobs read the
                       last row of tables at 0x20000 (D = 64, index 63) and
                       0x10000 (D = 128, index 31), each ending exactly at a
                       4 KB boundary with DECERR above.
``fp8_code7``          format code 7 and the codes 0x0D and 0x86, whose low
                       three bits read as FP8 formats, rejected with
                       ``DESC_INVALID``, among valid FP8 jobs
``fp8_all_formats``    all seven formats in one job, in every mode, with INT32
                       and INT64 lists, FP32 and BF16 output, empty bags, edge
                       values and, at D = 256, FP8 tables of all 256 codes
=====================  ========================================================

At D = 16, 32 and 64 no FP8 row can cross a 4 KB boundary, because the
table base is 64-byte aligned and the pitch divides 4 KB. At those D,
``fp8_4k_rows`` places the boundary between rows and at the end of the last
row.

``make measure-gather`` also runs ``fp8_gather``, the gather measurement
with E4M3 rows at D = 256 in place of BF16 rows at D = 128 and otherwise
the same conditions (default build, 16 samples of eight tables, 32 lookups a
bag, 190 to 210 cycles of read latency, 10% address stalls). The figure has
no target of its own. The measurement fails when the case fails or prints
no figure. An FP8 piece carries 64 bytes, so one piece a cycle gives 0.5 of
128 bytes a cycle.

==========================  ================  ================  =============
Rows                        Into the pooling  At the read       Target
                            unit              ports
==========================  ================  ================  =============
BF16, D = 128               0.984             0.986             0.90
FP8 E4M3, D = 256           0.498             0.498             none
==========================  ================  ================  =============

The figures are in units of 128 bytes a cycle, from ``make measure-gather``
on the sources with the pinned hot-row cache. Neither run looks up the
cache. Before the cache the BF16 run gave 0.991 and 0.987.
The FP8 run delivered 16,448 pieces into the pooling unit, about one a
cycle.

Every measurement also prints the time of each job from its start stamp to
its end stamp, which leaves out the register accesses and completion polls
of the testbench. These share one random stream with the memory models, so
a run at the same seed on changed sources sees other read latencies.
``make measure-gather-seeds`` therefore runs the BF16 case again on the same
memory contents at the testbench seeds in ``GATHER_SEEDS`` (1 to 32 unless
set) and gives the mean, least and greatest figures and job times. You
should compare sources by these means. The target is not part of CI.

=================  ==================  ==================  ====================
Sources            Into the pooling    At the read ports   Job cycles
                   unit
=================  ==================  ==================  ====================
With the cache     0.992 (0.977 to     0.987 (0.979 to     9,844 (9,788 to
                   0.998)              0.987)              9,938)
Before the cache   0.992 (0.982 to     0.987 (0.984 to     9,830 (9,764 to
                   0.997)              0.988)              9,906)
=================  ==================  ==================  ====================

At seed 122, the seed of ``make measure-gather``, the job took 9,836 cycles
with the cache and 9,848 before it, although the run ended 181 cycles
later. The lookup stage of the cache places every row request four cycles
later at the issuer. This delays the first row burst of a job but not the
rate, because in this run the row requests queue at the issuer for free
read IDs, which hides the lookup's latency. The mean job time is 14 cycles
longer with the cache, a difference that 32 seeds do not resolve from the
spread between seeds.

Counter clears
--------------

A write to a counter clears it in the cycle the write is accepted, so a read
accepted in the next cycle returns zero and only an increment in the write's
own cycle can be lost (Feshie-EMB interface, sections Registers and
Simultaneous events). ``make test-top-directed`` checks every counter that a
write clears with the three cases below, on the default and small builds, in
the ci share too.

A case with a ``clear_counters`` list runs its jobs once as usual and then
sweeps each counter in runs of its own from reset. Every run seeds the
random stream again, arms the case's flips, rings every job with one
doorbell and then drives the AXI4-Lite port without drawing a random
number, so the memory models give the same responses in every run. The
testbench folds every handshake on the memory ports into a hash with its
cycle, and a run whose hash differs from the first run's fails the case,
because the runs could then not be compared. For each counter the sweep
goes as follows.

1. Two runs read the counter in every even and every odd cycle, and poll
   for the completions only from the cycle by which the first run found
   every job complete. Together they give the counter's value in every
   cycle.
2. One run for every cycle c from the one before the first increment to the
   one after it, and one more 16 cycles after the poll that found every job
   complete, has a write of zero to the counter accepted in cycle c and a
   read of it accepted in cycle c + 1.
3. Every run then checks the completion entries and reads the counter once
   more.

An access that is not accepted in its planned cycle fails the case. The
read in cycle c + 1 must return zero, and the final count must equal the
total less the traced value in cycle c + 1. The total is the model's, or
for ``GRAD_STALLS`` and ``GRAD_HOLDS``, which depend on timing, the count at
the end of the traced runs. The case also fails unless, for every counter,
one of the clears came in the cycle before an increment. The generator
writes one ``clear_counter`` line with the offset and the total for every
counter. It stops when a listed counter stays zero, when a flip is not on
the first job that can apply it (the sweep arms every flip before its one
doorbell), when the ring has no free slot beyond the jobs, when there are
more than 16 jobs, or when the case has patches, resets in mid-traffic or
stray responses.

==========================  ====================================================
Case                        Counters and jobs
==========================  ====================================================
``counter_clear``           ``ECC_CORRECTED``, ``HOT_LOOKUPS``, ``HOT_HITS``,
                            ``HOT_ECC_CORRECTED``, ``GRAD_CONTRIB``,
                            ``GRAD_MERGED``, ``GRAD_ROWS``, ``GRAD_GROUPS``,
                            ``GRAD_ECC_CORR``, ``GRAD_STALLS``, ``GRAD_HOLDS``
                            and ``HOT_UPDATED``. A pin job of two FP32 rows at
                            D = 16 with one bit flipped in a data codeword, a
                            gather of one sample with ``flags[6]`` that looks
                            each row up three times with one bit flipped in the
                            scratchpad, and a backward job into the same table
                            with one bit flipped in the first accumulator word,
                            a repeated row, a row in two groups and write
                            responses held 40 cycles
``counter_clear_ue``        ``ECC_UNCORRECTED``, ``HOT_ECC_UNCORR`` and
                            ``GRAD_ECC_UNCORR``, with two bits flipped in each
                            of the same three jobs
``counter_clear_parity``    ``HOT_TAG_PARITY``, with one bit flipped in the pin
                            job's first entry, followed by the gather
==========================  ====================================================

A copy of the RTL in which a clearing write took effect one cycle late
failed all three cases on both builds, at the first clear, on the clear
assertions of ``fsh_cmd_regs_chk``. With Verilator's error limit raised so
that the runs went on, the sweep's own checks failed as well, with a wrong
read after the clear or a wrong final count for every swept counter. The
same copy failed ``make test-cmd`` on both builds and both seeds, on the
assertions and on the testbench's own check of the clear pulse.

Row burst assertions
--------------------

``fsh_issue_chk`` holds two assertions on the issuer's row bursts. They run
wherever the checker is bound, which is ``test-rob``, ``test-rob_gather``
and every ``tb_top`` build.

======================  ======================================================
Assertion               Check
======================  ======================================================
``a_burst_write``       every accepted read address is followed in the next
                        cycle by the reorder buffer's ID-table write with the
                        same ID
``a_row_burst_beats``   every row burst starts where the row's previous burst
                        ended, the row has no more bursts than it was
                        allocated, and its last burst ends exactly at the beat
                        count that the reorder buffer expects for the row
======================  ======================================================

Both the issuer's burst lengths and the reorder buffer's expected beats come
from the ``beats`` field of the same row request. ``a_row_burst_beats``
therefore checks the issuer against the reorder buffer, not the row size
itself. The row size is checked by ``test-idx``, which compares the beat
count of every row request with its model, and by ``fp8_4k_rows``.

Port checkers and stray responses
---------------------------------

``fsh_axi_rd_chk`` and ``fsh_axi_wr_chk`` are bound into ``fsh_top`` in
every ``tb_top`` build. Their counts of open read bursts, kept by port and
ID, and of writes waiting for B follow the drop rule of the specification
(Feshie-EMB interface, section Read IDs), so an R beat or B response whose
ID has no transaction outstanding is not counted. The write port uses ID 0
only, and a B response on any other ID is never counted. The plusarg
``+inject_stray`` switches off only ``a_b_expected``, which flags a B
response on an ID other than 0 or with no write waiting. The generator
passes it to every case with stray responses except
``stray_b_then_gather``.

A stray B response is not legal AXI, so ``a_b_expected`` fires on it in a
run without the plusarg. If you inject one in such a run, switch the
assertions off for the edge that takes it, as ``stray_b_then_gather`` does
with ``$assertoff`` and ``$asserton``. No assertion of the read port checker
looks at stray R beats, because its count of open bursts feeds only
``c_rd_reset_outstanding``.

=======================  ======================================================
Case                     Contents
=======================  ======================================================
``stray_after_reset``    a stray R beat on every read ID from the first cycle
                         out of reset and two stray B responses, each
                         followed by a check that ``STATUS.PROTO_ERR`` is
                         set, then normal jobs, with ``+inject_stray``
``stray_b_then_gather``  a B response with ID 5 and no write waiting after
                         reset, without ``+inject_stray`` and with every
                         assertion off for that one edge, then
                         ``STATUS.PROTO_ERR`` expected set and cleared, and
                         one gather job checked against the model
=======================  ======================================================

``stray_b_then_gather`` runs on the default and small builds in the ci
share. With the port checkers of before the drop rule, which counted every B
response, it failed on both builds at ``a_waiting_max`` on the job's first
write.

RAM wrappers on the macro models
--------------------------------

``make test-macros`` runs ``tb_macros``, which instantiates ``tb_ram`` once
for each array shape. ``tb_ram`` drives both wrappers of that shape and
compares them with arrays of its own. The testbench is built twice, once
with the flop arrays and once with ``FSH_ASAP7_MACROS`` and the macro
models of ``dv/macros/``, and each build runs seeds 1 and 2. A macro model
writes the whole word or reads it, and it puts random data on its output
after a cycle without a read, so a wrapper that expects the macro output to
hold fails.

The shapes are every wrapper instance of the default, small and mid builds
and the arrays below, which reach the other tilings of ``fsh_ram_sp``.

=================  =========  =============================================
Width by depth     Select     Macros
=================  =========  =============================================
576 by 256, 128    direct     2 ``fakeram7_256x256``, 2 ``fakeram7_256x32``
576 by 64          direct     2 ``fakeram7_64x256``, 2 ``fakeram7_256x32``
512 by 128         copies     2 ``fakeram7_256x256``
768 by 300         direct     3 ``fakeram7_256x256`` in each of 2 rows
288 by 600         copies     1 ``fakeram7_256x256`` and 1 ``fakeram7_256x32``
                              in each of 3 rows
480 by 256         copies     1 ``fakeram7_256x256``, 7 ``fakeram7_256x32``
512 by 64          copies     2 ``fakeram7_64x256``
480 by 40          direct     2 ``fakeram7_64x256``
144 by 48          copies     1 ``fakeram7_64x256``
72 by 64           copies     3 ``fakeram7_256x32``
40 by 600          copies     2 ``fakeram7_256x32`` in each of 3 rows
=================  =========  =============================================

Each shape first writes every word, then runs 10,000 cycles of random
requests, a fifth of them to the word last written and a fifth to the word
of the cycle before. The single-port wrapper is checked on every read, and
its read data must hold until the next read. The run fails unless each
pair of back-to-back requests (read or write after read or write) occurred
on one word and on two words. The 1R1W wrapper must also see a read and a
write of one word in the same cycle. A reset is asserted once in mid-traffic
and once between the falling and the rising edge of a write, and every word
is read back after the second.

The target also lints the three builds with the macros (Verilator ``-Wall``
and slang) and checks that the elaborated testbench instantiates each of
the four macros. It does not count the macros of each shape. The counts in
the table above were read from the elaborated testbench once. Note that
simulation has no delays, so the falling-edge copies and ``DIRECT_SELECT``
give the same results here. Their timing is checked by ``make synth``.

``make test-top-macros`` builds ``tb_top`` on the default build with the
macro models and runs ``first_fp32_f2`` and one random job.

Port constraints
----------------

``make test-sdc``, which ``make pnr-check`` runs before it reads the layout
reports, times ``syn/constraints.sdc`` with OpenSTA on a netlist of
two ASAP7 cells (``dv/sdc/fsh_sdc_hold.v``). A ``DFFHQNx1_ASAP7_75t_R`` flop
takes its D from the input ``in_data``, and its QN drives an
``INVx1_ASAP7_75t_R`` to the output ``out_data``. The test reads the five
RVT FF Liberty files that the layout runs use at the fast (BC) corner and
then the constraints with ``FSH_LAYOUT`` set, as a layout run does. The
clock is ideal. The port delays are read back from what OpenSTA writes with
``write_sdc``.

==================================  ===========================================
Check                               Must be
==================================  ===========================================
clock period                        2,500 ps
``in_data`` delays                  500 ps maximum, 50 ps minimum
``out_data`` delays                 500 ps maximum, -50 ps minimum
reference pin of every port delay   ``u_flop/CLK``
hold slack at ``out_data``          negative
==================================  ===========================================

An input may change 50 ps after the edge, so every unit asks its
neighbour's outputs to hold that long, which is a minimum output delay of
-50 ps. The flop and inverter reach ``out_data`` in less than 50 ps at the
fast corner, so the output must be reported as a hold violation. A positive
minimum output delay would lower the requirement below zero, and the test
would then fail because every flop meets it. With the constraints of this
revision ``make test-sdc`` reports an arrival of 34.3 ps, a required time of
50.0 ps and a slack of -15.7 ps at ``out_data``. It also prints the hold
slack at ``u_flop/D`` (40.8 ps), which is not checked.

The test fails on any line of the written constraints that it does not
know, so a new port constraint in ``syn/constraints.sdc`` must be added to
the test as well. It also fails when ``sta`` is not on the path, when
``FLOW_HOME`` is not set or holds no ASAP7 libraries, and when OpenSTA stops
with an error or runs longer than 120 s. You can time another constraints
file with ``SDC_CONSTRAINTS=<file>``.

Pinned hot-row cache
====================

The reference model keeps the cache of the build across the jobs of a case:
the ways of every set, the copy of every pinned row, the flips armed by
``HOT_INJECT`` and the cache registers. A pin or unpin job takes its list in
order and decides every entry at once, because the specification makes no
outcome depend on when the memory answers. A gather job with ``flags[6]``
looks each row request up before it would read the row from memory.

Model rules
-----------

=========================  ====================================================
Rule                       What the model does
=========================  ====================================================
set                        XOR of the slices of address bits 47:4, log2
                           ``HOT_SETS`` bits each, checked against a bit-by-bit
                           form of the definition for 16 to 256 sets
entry                      bits 43:0 address bits 47:4, 46:44 format, 50:47
                           D / 16 - 1, 60:51 first beat, 61 even parity
pin entry                  list beat error (``RD_ERR``), then the entry checks
                           (``DESC_INVALID``), then the duplicate check against
                           valid and taken ways, then the lowest free way and
                           the room between the fill pointer and ``HOT_BEATS``
                           (``HOT_FULL``), then the row read (``RD_ERR``)
beats                      ceil((o + S) / 64) beats from the row's first beat,
                           rounded up to even, the padding beats written as
                           zeros
failed entry               its beats stay used and its way stays taken until
                           the job ends, so a later copy is a duplicate
unpin list                 clears every valid way whose entry equals the list
                           entry, gives no beats back
unpin all                  clears every way and the fill pointer, never
                           rejected
completion                 failed entries in ``CQ_POISONED``, an error bit for
                           each code among them, first error at the lowest
                           failing position as the sample, feature 0
lookup                     only in gathers with ``flags[6]``, never for the
                           dense vector or a poisoned request (index out of
                           range, failed index or weight read, bag with an
                           offset error)
hit                        reads the copy, issues no row burst, and checks
                           each codeword holding elements once, scale and bias
                           and neighbouring bytes left out
scale and bias             one codeword read first on every INT8 or INT4 hit. A
                           double error poisons the request with ``ECC_UE``,
                           counts a lookup, a hit and one uncorrectable
                           codeword, and reads neither the data store nor
                           memory
tag parity                 a valid way with bad parity never hits, and a
                           lookup that finds one counts once in
                           ``HOT_TAG_PARITY`` and reads memory
row bursts                 every dense row and every row request that is
                           neither poisoned nor a hit, split at 4 KB
reset                      empties the cache, clears the counters and
                           ``HOT_INJECT``
=========================  ====================================================

Where the specification leaves a choice, the model takes the following one.

* A flip is applied to an item when the item is written. A tag entry is
  written when its entry takes a way, a data beat when its read data
  arrive, and a scale and bias codeword only for INT8 and INT4 rows. With
  several rows in a pin job the model takes them in list order, so every
  directed flip uses a job of one row. Within the row it takes the row's
  reads (at most 16 beats, never across 4 KB) in beat order, except that a
  read with a beat that the testbench holds back comes after the others.
  A directed flip therefore uses a row read in one burst, or a row split at
  4 KB whose first read is held back 2,000 cycles, so that the flip lands in
  the first beat of the second read.
* Two bit positions that are equal flip one bit, as for ``ECC_INJECT``. A
  flip applied to a position beyond the item's width changes nothing and
  still clears ``ARM``.
* A tag flip changes the entry for pin and unpin jobs too, since they
  compare entries without checking parity.
* ``HOT_TAG_PARITY`` counts every lookup whose set holds a valid way with
  bad parity, also when another way of the set hits.

Files for the testbench
-----------------------

``fsh_gen.py`` writes the cache's expected values beside the other case
files.

==========================================  ======================================
Line or file                                Meaning
==========================================  ======================================
``hot <sets> <ways> <beats>``               build line for the ``BUILD2`` check
``hot_inject <job> <value> <applied>``      ``HOT_INJECT`` written before the
                                            doorbell of the job with every earlier
                                            job completed, and whether the job
                                            clears ``ARM``
``patch <job>`` and ``patch.hex``           beats written into memory after the
                                            job completes, lines of job, address
                                            and beat
``hot_regs`` with seven decimal values      ``HOT_LOOKUPS``, ``HOT_HITS``,
                                            ``HOT_ENTRIES``, ``HOT_FILL``,
                                            ``HOT_ECC_CORRECTED``,
                                            ``HOT_ECC_UNCORR`` and
                                            ``HOT_TAG_PARITY`` after the last
                                            completion
``row_bursts.txt``                          every row burst of the case as
                                            address and beat count, compared as a
                                            multiset
``cq.txt``                                  the error field holds 8 bits and the
                                            first code 4 bits (``HOT_FULL`` is
                                            bit 7 and code 8)
==========================================  ======================================

The generator rings a separate doorbell for every job that has an
injection and after every job that has a patch. A case that resets in
mid-traffic takes no patch, because its second run would pin the patched
rows.

Directed cases
--------------

Every case runs on the default and small builds at full size, and
``hot_ue_wide`` also runs on the mid build. The ci share runs ``hot_pin_mixed``,
``hot_odd_beats``, ``hot_neighbour_ue``, ``hot_ring``, ``hot_inject``,
``hot_reset`` and ``hot_stop`` on the default build only. A job whose D exceeds a build's ``D_MAX`` is
left out on that build. The generator stops when
the model does not give the completions, hit counts, row bursts, entry
outcomes or cache registers that the case was written for.

=======================  ==========================================================
Case                     Contents
=======================  ==========================================================
``hot_pin_mixed``        56 rows of all seven formats at D = 64 and D = 16 pinned,
                         then gathers of hits and misses with ``flags[6]`` set and
                         clear, in every mode. INT8 and INT4 rows at D = 64 and FP8
                         and INT4 rows at D = 16 start at all four 16-byte offsets
                         of a beat. FP32 rows always start at offset 0, and FP16
                         and BF16 rows at 0 or 32, because their pitch is a
                         multiple of 32.
``hot_odd_beats``        rows of one beat (BF16, FP32, INT8 at D = 16, FP8 and INT4
                         at D = 48) pinned by the first job after reset and hit,
                         and a BF16 row of D = 64 at byte 16 of its beat (three
                         beats), with no ECC count allowed
``hot_neighbour_ue``     flips into codewords of a pinned row's beat that hold a
                         neighbouring FP8 row, INT8 padding or an INT8 scale and
                         bias, which must change nothing, then a double flip into
                         the row's own codeword, which must poison its bag
``hot_dup``              a list with a row twice adjacent, a row twice far apart
                         and a row whose first read fails named twice, then
                         gathers whose hits and bursts show which rows are pinned
``hot_ring``             gather with rows held 1,200 and 1,500 cycles, pin,
                         gather, unpin list with a row not pinned and a bad entry,
                         gather, unpin all, gather, all in one doorbell
``hot_4k_fail``          the INT8 row at byte 4048 of a page with SLVERR on its
                         first burst and its second held 2,000 cycles, a later
                         row of the same set, gathers of that row, and a second
                         pin job that takes the freed way
``hot_inject``           one and two bits into a data codeword, a scale and bias
                         codeword and a tag entry, the parity bit alone, a bit
                         beyond the item and the reserved target, each followed by
                         a gather of the row
``hot_stale``            pinned rows changed in memory, then gathers with and
                         without ``flags[6]``, an unpin and a gather again
``hot_full``             a set filled past its ways, and the data store filled to
                         two beats short, a row that does not fit, a row that
                         does and one more that does not, then rejected pin and
                         unpin jobs, kind 5 and an unpin all with a bad list
                         address
``hot_reset``            a reset with three reads of a pin job outstanding
``hot_reset_gather``     a reset once half of the output of gathers with hits is
                         written
``hot_stop``             STOP with a gather in flight and a pin job rung behind it
``hot_ue_wide``          double flips into pinned rows' own codewords: half 1 of an
                         FP32 chunk at D = 64, chunk 0 and chunk 1 at D = 128
                         (default and mid builds), chunks 2 and 3 at D = 256
                         (default build). The bags read the bad row as their
                         first or last row, or read two bad rows, and later
                         bags of the same scratchpad slot are clean. Every
                         poisoned bag must count once in ``CQ_POISONED``
=======================  ==========================================================

Random cases
------------

Six seeds in ten of ``make test-top`` and ``make regress`` get pin and unpin
jobs between their gather jobs, unless the seed checks STOP, fills the
completion queue or flips scratchpad bits. The positions and kinds come
from the seed alone. About a third of the gathers get a pin job ahead of
them, and after the first pin job an unpin list or an unpin all comes now
and then. A pin list holds 1 to 24 rows of the gathers up to the next
unpin all, most of them rows that a bag looks up, sometimes a repeated
entry and sometimes rows of one set that can overflow it. One pin job in
seven carries a list beat error, a row read error, a bad entry or a field
that rejects the job. Seven
gathers in ten set ``flags[6]``. On seeds 1 to 30 of all three builds, with
and without scenarios, the generator wrote 381 pin and unpin jobs, some of
them rejected. Their entries were taken without error 3,008 times, as
duplicates 580 times, and failed with ``DESC_INVALID`` 28 times, ``RD_ERR``
36 times and ``HOT_FULL`` 73 times. The summary of ``make regress`` counts
the pin, unpin-list and unpin-all jobs of each build and the gathers that
the model gives cache hits, for the random and the directed cases apart.

Gather with hits
----------------

``make measure-hot`` runs the cache's gather target on the small build. A
pin job pins rows 0 to 127 of a BF16 table of 1,024 rows at D = 64. A gather
job with ``flags[6]`` then reads 16 samples of eight features from that
table with 32 lookups a bag, 24 of them to the pinned rows and 8 to the
others, in random order (``measure_hot``). Reads take 190 to 210 cycles,
return out of order and see 10% address stalls, as in
``make measure-gather``. The same case with an unpin-all job in place of the
pin job (``measure_hot_nopin``) gives the figures without hits on the same
gather job. Both runs compare every output byte, completion entry and row
burst with the reference model.

The monitor reads the row-table occupancy from the issuer's entry credit
(``entry_credit_q``) in every cycle. It takes L, the latency of a missed
row, from the allocation message to the last beat of the row's last burst
at the read port, following the row by its entry and its burst IDs. The
mean occupancy and the allocation rate are taken over the same middle of
the run as the gather rate, and their ratio is the mean time an entry is
held (Little's law).

===============================  ================  ================
Figure                           With pins         Without pins
===============================  ================  ================
Into the pooling unit            0.978             0.307
At the read port                 0.253             0.307
Row bursts, issued and model     1,040             4,112
Peak row-table occupancy         445 of 512        116 of 512
Cycles with the table full       0                 0
Mean row-table occupancy         412.1             72.3
Allocations a cycle              1.000             0.307
Cycles an entry is held          412.2             235.6
Mean L                           204.3             205.4
===============================  ================  ================

The rates are in units of 128 bytes a cycle and the other figures in
entries or cycles, all from ``make measure-hot``. The cycles with the table
full are counted over the whole run. Pinning saves 3,072 row bursts, which
is the model's figure. The run with pins meets the target of 0.90. The
issuer allocates one row a cycle and the table does not fill, so the
occupancy grows through the run and the hold time is not a steady-state
figure. Without hits, the one read port's 64 IDs bound the gather at about
64 rows in 205 cycles.

The table counts as full only in cycles in which the entry credit is 0. A
freed entry reaches the credit in the cycle after its release and is taken
again in the next cycle, so a table that stays saturated shows a credit of
1 in most cycles and 0 only after a cycle without a free. With 256 entries
the run with pins held a mean of 255.2 entries while the credit was 0 in
only 750 cycles.

The two runs simulate 9,634 and 15,114 cycles. With the small build's
``tb_top`` already built, ``make measure-hot`` ran them in 2.9 s and 4.8 s
of wall time on a shared machine.

Cover points
------------

The format, pin, flip and count points sit in ``tb_top``, and the others in
the checkers of the command processor, issuer and reorder buffer. The
outcome points are marked once the testbench has judged the outcome against
the model.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Cover point
     - Event
     - Cases that reach it
   * - ``c_hot_hit_fp32``, ``c_hot_hit_fp16``, ``c_hot_hit_bf16``,
       ``c_hot_hit_int8``, ``c_hot_hit_int4``, ``c_hot_hit_e4m3``,
       ``c_hot_hit_e5m2``
     - a looked-up request of the format hits
     - ``hot_pin_mixed``, ``hot_odd_beats``
   * - ``c_hot_miss_fp32``, ``c_hot_miss_fp16``, ``c_hot_miss_bf16``,
       ``c_hot_miss_int8``, ``c_hot_miss_int4``, ``c_hot_miss_e4m3``,
       ``c_hot_miss_e5m2``
     - a looked-up request of the format misses
     - ``hot_pin_mixed``
   * - ``c_hot_side_ue``
     - a hit leaves the cache poisoned by a scale and bias double error
     - ``hot_inject``
   * - ``c_hot_pin_clean``, ``c_hot_pin_invalid``, ``c_hot_pin_rejected``,
       ``c_hot_pin_full``, ``c_hot_pin_rd_err``
     - a pin job with every entry pinned or duplicate, a bad entry, a rejected
       job, ``HOT_FULL`` and ``RD_ERR``
     - ``hot_pin_mixed``, ``hot_full``, ``hot_dup``, ``hot_4k_fail``
   * - ``c_hot_unpin``, ``c_hot_unpin_all``
     - an unpin-list and an unpin-all job
     - ``hot_ring``, ``hot_stale``, ``hot_full``
   * - ``c_hot_flip_data_one``, ``c_hot_flip_data_two``,
       ``c_hot_flip_side_one``, ``c_hot_flip_side_two``,
       ``c_hot_flip_tag_one``, ``c_hot_flip_tag_two``
     - a flip of one or two bits applied to a data codeword, a scale and bias
       codeword and a tag entry
     - ``hot_inject``, ``hot_neighbour_ue``
   * - ``c_hot_corrected``, ``c_hot_uncorrected``, ``c_hot_tag_parity``
     - a case ends with a non-zero count
     - ``hot_inject``
   * - ``c_cmd_hot_behind_gather``
     - a pin or unpin job waits at the completion barrier behind a gather job
       in flight
     - ``hot_ring``, ``hot_dup``, ``hot_full``
   * - ``c_cmd_hot_creq_stall``
     - the fill engine holds a control read that the issuer does not take yet
     - the pin jobs of ``test-cmd``
   * - ``c_issue_hot``
     - the issuer allocates a hit row
     - ``hot_pin_mixed`` and every hot case
   * - ``c_rob_hot_read``
     - a release reads the cache data store
     - ``hot_pin_mixed`` and every hot case
   * - ``c_rob_hot_ue``
     - a released piece of a hit row carries ``ECC_UE``
     - ``hot_inject``, ``hot_neighbour_ue``

Model test
----------

``make test-model`` checks the set fold against the bit-by-bit form, the
tag layout and its parity, the way a pin takes after an unpin, duplicates
adjacent and far apart, a failed first copy, the failed way rule within a
job and after it, a full set, a full data store on the small build, unpin
lists with near misses in format and D, unpin all with a bad list address,
the rejected pin jobs and kind 5, bad entries and a list beat error, the
row bursts of a gather with hits, misses, a poisoned request and a 4 KB
split against a form written from the Rows section, the copy taken at pin
time, and each flip target with its counts.

onnxruntime cross-check
-----------------------

The cross-check reads rows from memory and knows nothing of the cache. It
leaves out pin and unpin jobs, and gather jobs whose hits read a copy that
memory no longer holds, which only a case with patches can give. Every other
gather job with hits is checked as usual, which checks the hit's copy
against the memory it was taken from. The model test runs one such job and
leaves out the one after a patch.

Unit test
---------

``make test-hot`` runs ``fsh_hot`` alone, with its checker bound, against a
model of the cache kept in the testbench. The model holds the ways of every
set, the copy of every pinned row with its flipped codewords, the armed
injection and the seven counters, and takes each pin or unpin job as a
whole when it is offered, as the model rules above describe. A memory
responder answers the control reads with random latency, interleaves the
beats of different reads, holds some bursts back for hundreds of cycles and
sends beats of other requesters in between. The testbench compares every
looked-up request, every job end, every control read, every data-store read
and every counter with the model.

======================  ==================================================
Step                    Contents
======================  ==================================================
reset                   random state, a lookup in the first cycle that the
                        unit takes
odd rows                rows of an odd beat count, padding read back
formats                 every format at every 16-byte offset
duplicates              a row twice adjacent, twice far apart, and after a
                        failing first copy
failed way              a failed row across 4 KB with its second burst held
                        back, and a list whose second burst comes late
full                    a set filled past its ways, an unpin and a pin that
                        takes the freed way, then the data store filled to
                        two beats short, a row that does not fit, a row
                        that fills it exactly and one more that does not, in
                        a list longer than one control read
entry errors            bad entries and list beat errors in pin and unpin
                        lists, every entry check once, and unpin entries that
                        differ from a pinned row only in format or D
tag inject              one flip, a hit beside the bad way, two flips that
                        move the first beat, the parity bit alone, a bit
                        beyond the entry and the reserved target
side inject             one and two flips in data and check bits, and a flip
                        with both positions equal
data inject             one and two flips, in and out of the row's elements,
                        read with element masks, all codewords and random
                        masks, and a flip with both positions equal
clear                   clears held while the counters would count
stream                  one request a cycle with the issuer always ready
random                  60 rounds of pin, unpin and unpin-all jobs with bad
                        entries, list and row read errors and held bursts,
                        then lookups and reads
reset mid-pin           a reset with reads of a pin job outstanding
======================  ==================================================

The test runs on three builds with fixed seeds.

=========  ========  ========  =========  =======  =====
Build      Sets      Ways      Beats      D_MAX    Seeds
=========  ========  ========  =========  =======  =====
default    256       4         1,024      256      1, 2
small      128       4         512        64       3
mid        64        2         256        128      4
=========  ========  ========  =========  =======  =====

Scenario counts
~~~~~~~~~~~~~~~

The testbench counts the scenarios below as the model decides them, prints
every count at the end of a run, and fails the run when a count is zero on a
build where the scenario can occur. Only ``CASE_PIN_OVER_16_BEATS`` cannot
occur on every build. Only an FP32 row of D = 256 that does not start at a
beat boundary takes more than 16 beats, so the small and mid builds
(``D_MAX`` 64 and 128) report it as impossible instead of failing.

==============================  ==============================================
Count                           Scenario
==============================  ==============================================
``CASE_LOOKUP_OFF``             request without the lookup flag, passed on
``CASE_LOOKUP_POISONED``        poisoned request, passed on without a lookup
``CASE_HIT_FP32`` to            hit of a row of the format, one count per
``CASE_HIT_E5M2``               format
``CASE_MISS``                   lookup that finds no matching way
``CASE_MISS_NEAR``              miss beside a valid way with the same address
                                and another format or D
``CASE_TAG_PARITY_MISS``        lookup that misses and finds a way with bad
                                parity
``CASE_TAG_PARITY_BESIDE_HIT``  lookup that hits and also finds a way with bad
                                parity
``CASE_SIDE_CORRECTED``,        hit whose scale and bias codeword has one or
``CASE_SIDE_UNCORRECTED``       two flipped bits
``CASE_DATA_CORRECTED``,        checked data codeword read with one or two
``CASE_DATA_UNCORRECTED``       flipped bits
``CASE_DATA_FLIP_UNCHECKED``    flipped data codeword read without its check
``CASE_PADDING_READ``           read of a padding beat
``CASE_PIN_NEW``                entry pinned
``CASE_PIN_ODD_BEATS``          pinned row with a padding beat
``CASE_PIN_ACROSS_4K``          pinned row that crosses a 4 KB boundary
``CASE_PIN_OVER_16_BEATS``      pinned row of more than 16 beats
``CASE_STORE_EXACTLY_FULL``     pin that moves the fill pointer to
                                ``HOT_BEATS``
``CASE_WAY_AFTER_UNPIN``        pin that takes a way an unpin freed
``CASE_WAY_AFTER_FAILURE``      pin that takes a way a failed row freed
``CASE_DUP_ADJACENT``           duplicate of the entry just before it
``CASE_DUP_EARLIER_JOB``        duplicate of a row pinned by an earlier job
``CASE_DUP_SAME_JOB``           duplicate of a row pinned earlier in the job
``CASE_DUP_FAILED``             duplicate of a row whose read failed earlier
                                in the job
``CASE_FULL_NO_WAY``            ``HOT_FULL`` because the set has no free way
``CASE_FULL_NO_ROOM``           ``HOT_FULL`` with a free way but no room
``CASE_INVALID_UNALIGNED``,     ``DESC_INVALID`` pin entry by address
``CASE_INVALID_HIGH_ADDR``      alignment and by address range
``CASE_INVALID_FORMAT``         ``DESC_INVALID`` pin entry by format
``CASE_INVALID_DIM_RANGE``,     ``DESC_INVALID`` pin entry by D out of range
``CASE_INVALID_DIM_STEP``       and by D not a multiple of 16
``CASE_ROW_RD_ERR``             ``RD_ERR`` on the row read of an entry
``CASE_ROW_RD_ERR_SPLIT``       ``RD_ERR`` on a row read of more than one
                                burst
``CASE_LIST_RD_ERR_PIN``        ``RD_ERR`` on a list beat of a pin job
``CASE_LIST_ACROSS_4K``         list that crosses a 4 KB boundary
``CASE_LIST_OVER_16_BEATS``     list of more than 16 beats
``CASE_UNPIN_CLEARS``           unpin entry that clears a way
``CASE_UNPIN_NOT_PINNED``       unpin entry of a row that is not pinned
``CASE_UNPIN_NEAR``             unpin entry that differs from a pinned row
                                only in format or D
``CASE_UNPIN_INVALID``          ``DESC_INVALID`` entry of an unpin list
``CASE_LIST_RD_ERR_UNPIN``      ``RD_ERR`` on a list beat of an unpin job
``CASE_UNPIN_ALL``              unpin-all job
``CASE_TAG_FLIP_ONE``,          flip of one or two bits applied to an entry
``CASE_TAG_FLIP_TWO``
``CASE_SIDE_FLIP_ONE``,         flip of one or two bits applied to a scale and
``CASE_SIDE_FLIP_TWO``          bias codeword
``CASE_DATA_FLIP_ONE``,         flip of one or two bits applied to a data
``CASE_DATA_FLIP_TWO``          codeword
``CASE_DATA_FLIP_PADDED_ROW``   data flip into a row with a padding beat
``CASE_FLIP_BEYOND_ITEM``       flip applied at a position beyond the item
``CASE_FLIP_SAME_BIT``          flip with two equal positions
``CASE_INJECT_RESERVED``        pin job with target 3 armed
``CASE_CLEAR_WHILE_COUNTING``   lookup while a counter clear is held
``CASE_LOOKUP_FIRST_READY``     lookup in the first cycle the unit takes one
                                after reset
``CASE_RESET_MID_PIN``          reset with reads of a pin job outstanding
==============================  ==============================================

Some events of the specification have no count, because they cannot
occur in the unit test. A rejected pin or unpin job (``batch`` zero or a
bad list address) and a ``HOT_INJECT`` write in the cycle of its flip are
handled by the command processor and never reach ``fsh_hot``. A clearable
counter needs 2^32 increments to saturate, which no run of the unit test
reaches.

=======  ====  ======  ========
Build    Seed  Cycles  CPU time
=======  ====  ======  ========
default  1     27,555  8.7 s
default  2     26,294  9.0 s
small    3     24,966  8.1 s
mid      4     24,720  6.3 s
=======  ====  ======  ========

The cycles are those that ``make test-hot`` prints at the end of each run,
and the CPU times are those that Verilator reports at the end of each run of
``make test-hot COVERAGE=1``, whose builds are compiled at ``-O0`` (see
Build options of the unit tests). The Verilator build of each testbench
took 86 to 111 s of CPU time in that run and still dominates the time of
the target.

Backward scatter-add
====================

The reference model runs backward jobs on the same memory image as the
other jobs of a case, so a gather after a backward job reads the rows it
wrote, and a pinned row that it updated is hit with its new value. It keeps
the backward counters and ``GRAD_INJECT`` across the jobs of a case, as it
does for the cache.

Model rules
-----------

=========================  ====================================================
Rule                       What the model does
=========================  ====================================================
walk                       table by table, bags in sample order, lookups in
                           list order, with the offset, index and weight checks
                           of a gather
gradient                   one read of pitch / 64 beats per non-empty bag,
                           split at 4 KB, widened exactly, canonical NaN
coefficient                ``g`` in sum mode, ``fp32(fp32(1/L) * g)`` in mean
                           mode, ``fp32(w_i * g)`` in weighted mode
set                        XOR of the slices of address bits 47:6, log2
                           ``GRAD_SETS`` bits each, checked against a
                           bit-by-bit form for 4 to 64 sets
contribution               added into the entry of its row, else a new entry in
                           the lowest free way when the words fit, else the
                           group closes and the contribution opens the next
                           group
flush                      groups in order and entries in the order they were
                           opened, ``G' = fp32(G + a)`` with canonical NaN, one
                           row read and one row write of D/16 beats, each split
                           at 4 KB
errors                     bag errors at the bag, row errors at the entry's
                           first contribution, first error by sample, feature
                           and code, ``WR_ERR`` first only alone
injection                  the flip goes into the next accumulator word
                           written, which is word 0 of the first new entry
                           after the write of ``GRAD_INJECT``. A read of the
                           word in the read-add-write loop or at the flush
                           counts each flipped codeword, and a double error in
                           the loop poisons the entry
write-update               a written row replaces the beats of a valid cache
                           entry of the same address, FP32 and D, clears its
                           flips and counts in ``HOT_UPDATED``
reset                      clears the backward counters and ``GRAD_INJECT``
=========================  ====================================================

Where the specification leaves a choice, the model takes the following one.

* A bag poisoned by its offsets has no length, so its ``dY`` read may or may
  not be issued. The testbench accepts both.
* The destination row read of an entry poisoned in the loop may or may not
  be issued. A read of such a row cannot be matched to its place in program
  order, so the generator refuses a directed case in which such a row is
  also written, and a random case leaves those beats out of the order
  check.
* A row that is not written counts once per entry, so a row whose read
  fails in two groups counts twice in ``CQ_POISONED``.
* An uncorrectable codeword above D leaves the row unwritten, because the
  specification names the word.
* A flipped word in an entry whose row read fails is refused as undefined,
  because the specification does not say whether the flush decodes it.
* As for a gather, the error bits of a bag hold its lowest code only.
* The memory model keeps the data of a write whose response is an error, so
  a later group reads them.

Files for the testbench
-----------------------

==========================================  ======================================
Line or file                                Meaning
==========================================  ======================================
``grad <words> <sets> <ways>``              build line for the ``BUILD3`` check
``grad_regs`` with seven decimal values     ``GRAD_CONTRIB``, ``GRAD_MERGED``,
                                            ``GRAD_ROWS``, ``GRAD_GROUPS``,
                                            ``GRAD_ECC_CORR``, ``GRAD_ECC_UNCORR``
                                            and ``HOT_UPDATED`` after the last
                                            completion
``grad_limits <stalls> <holds> <holds>``    most ``GRAD_STALLS``, least and most
                                            ``GRAD_HOLDS``, -1 for no bound. The
                                            stalls are zero without a merge and
                                            the holds without a row in two groups
                                            of one job
``grad_job`` lines                          mode, ``dY`` format, closes by set and
                                            by words, and contributions to a row
                                            of a just closed group, for the cover
                                            points
``grad_inject <job> <value> <applied>``     ``GRAD_INJECT`` written before the
                                            doorbell of the job with every earlier
                                            job completed
``grad_b_delay <cycles>``                   every backward write response held for
                                            this many cycles
``reset_at <kind> <count>``                 reset once this many backward rows
                                            (``grad_rows``) or row bursts
                                            (``row_bursts``) are done
``grad_writes.txt``                         every row write in order as job, row,
                                            beat address and data
``grad_image.hex``                          the final value of every beat that
                                            backward jobs write
``grad_reads.txt``                          for every read of such a beat, in
                                            program order, the writes of the beat
                                            it must follow
``row_bursts_optional.txt``                 row bursts that may or may not be
                                            issued
==========================================  ======================================

Testbench checks
----------------

A write burst outside every gather output area is a backward row write. The
write monitor compares it with the next row of the model: address, one
burst per row or two where the row crosses 4 KB, full strobes and every
element bit for bit, and reports the first wrong word with its job and
seed. The burst is written into the memory image, so a later read sees it,
and the row counts as written once every burst of it has its response. A
row burst read of a beat that a backward job writes must have ``ARVALID``
after the response of every earlier write of that beat, counted in program
order, which is the read hold of the specification. At the end of the run
the memory image must equal the model's final image, and every expected
row must have been written. Completion entries, stamps, row bursts, the
backward counters with ``BUILD3``, and ``GRAD_INJECT`` after each job with
a flip are checked as for the other jobs. A reset restores the memory
image and the monitor, so the run after it starts from the case's first
image, and the writes before it must be a prefix of the model's. A case
with backward jobs fails on an engine built without the backward unit.

Directed cases
--------------

The cases run in ``make test-top-grad``. The ci share runs every case on the
default build and, on the small and mid builds, the cases whose groups
close differently there.

=========================  ==========================================================
Case                       Contents
=========================  ==========================================================
``grad_modes``             every mode with FP32 and BF16 gradients, rows repeated in
                           and across bags and tables
``grad_every_d``           every D from 16 to ``D_MAX`` from random initial
                           accumulator state, with the ECC counters at zero
``grad_close_set``         a set filled past its ways, then rows of the closed group
                           (``grad_close_set_mid`` with two ways)
``grad_close_words``       more distinct rows than the words of a group hold
``grad_close_hit``         a close by a full set followed at once and up to five
                           lookups later by a row of the closing group, at D = 16 and
                           64 (``grad_close_hit_mid`` at 16 and 128)
``grad_repeat``            a row repeated back to back and three lookups apart
``grad_read_hold``         rows in consecutive groups with write responses held 400
                           cycles and reads returned at once, ``GRAD_HOLDS`` above
                           zero (``grad_read_hold_mid``)
``grad_inject``            two bits into a word hit again before the flush and into
                           one that is not, check bits, single flips in the loop and
                           at the flush, and a flip left armed by a job without
                           contributions
``grad_errors``            ``dY`` and destination row read errors, indices out of
                           range, write errors alone and behind another error,
                           offset and weight errors, a BF16 table and an ignored
                           output address
``grad_empty_mean``        empty bags in mean mode, and a job without contributions
``grad_tables``            T = 1 and T = 63 (``grad_tables_small`` with T = 15)
``grad_pinned``            rows pinned until the cache is full, then three steps of a
                           backward job and a gather that hits the new rows with no
                           row burst (``grad_pinned_small``)
``grad_ring``              a wrapped ring of gather, pin, backward, gather, unpin,
                           backward and gather on the same rows
``grad_reset_flush``       a reset once 20 rows of a backward job are written, with a
                           register access in the first cycle after it
``grad_reset_collect``     a reset during the gradient reads, before the first row
                           write
``grad_stop``              STOP with a gather in flight and a backward job waiting
=========================  ==========================================================

Random cases
------------

``fsh_gen.py --random SEED --backward`` puts one to three backward jobs
among the gathers and pin jobs of the seed, from a random stream of their
own, so the other jobs of the seed stay as they are. Half of them write the
rows of an earlier FP32 gather table, which pin jobs may have pinned. The
bags draw about half their lookups from up to 16 hot rows, and some bags
draw rows of one set, which fills sets on every build and words on the
small and mid builds. A third of the seeds also get a ring of pin,
backward, gather, unpin and backward on the rows of one gather table. Three
jobs in ten carry a fault and one in seven of the others a flip.
``make test-top-grad`` runs seeds 1 to 3 on every build, and 1 to 8 at full
size.

Cover points
------------

The points sit in ``tb_top`` and are marked once the testbench has judged
the job: a completion entry that matched with no miss so far, or a counter
that matched at the end of the run.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Cover point
     - Event
     - Cases that reach it
   * - ``c_grad_sum_fp32``, ``c_grad_sum_bf16``, ``c_grad_mean_fp32``,
       ``c_grad_mean_bf16``, ``c_grad_wsum_fp32``, ``c_grad_wsum_bf16``
     - a backward job of the mode and ``dY`` format
     - ``grad_modes``
   * - ``c_grad_close_set``, ``c_grad_close_words``
     - a group closed by a full set and by full words
     - ``grad_close_set``, ``grad_close_words``
   * - ``c_grad_close_hit``
     - a contribution to a row of the closing group within six contributions
       of the close, which the lookup stage must replay
     - ``grad_close_hit``
   * - ``c_grad_offset_err``, ``c_grad_idx_range``, ``c_grad_rd_err``,
       ``c_grad_ecc_ue``, ``c_grad_wr_err``
     - a backward job with the error
     - ``grad_errors``, ``grad_inject``
   * - ``c_grad_stall``, ``c_grad_hold``
     - a case ends with lookups stalled on a word in the loop, and with row
       reads held for a write response
     - ``grad_repeat``, ``grad_read_hold``
   * - ``c_grad_update``
     - a pinned row updated by a backward job
     - ``grad_pinned``, ``grad_ring``
   * - ``c_idx_grad_empty_bag``
     - the index fetch sends an empty bag of a backward job
     - ``test-idx``, ``grad_empty_mean``
   * - ``c_issue_direct_split``, ``c_issue_direct_beside_row``
     - a direct read split at 4 KB, and a direct read issued while a row
       waits for the same port
     - ``test-rob``, and ``grad_modes`` for the split
   * - ``c_direct_beat``
     - the reorder buffer passes a direct-read beat to the gradient unit
     - ``test-rob``, every backward case
   * - ``c_ow_grad_split``, ``c_ow_grad_end``
     - a backward row's first write burst cut at a 4 KB boundary, and a
       backward job's status taken after its last row
     - ``test-ow``, ``grad_modes``
   * - ``c_upd_write``
     - the cache writes a beat of a row updated by a backward job
     - ``test-hot``, ``grad_pinned``

Unit test
---------

``make test-grad`` runs ``fsh_grad`` alone against the reference model,
with the checkers of ``fsh_grad``, of its flush engine parts and of the
primitives bound. ``dv/unit/grad/grad_case.py`` lays out each job of a case
in the model's memory image, runs it in the model and writes a case file.
The testbench ``tb_grad`` plays the index fetch, the issuer with the
reorder buffer, the output writer and the registers of the command
processor.

The generator forms the bag tokens and row requests from the memory image
as the index fetch does. A bag poisoned by its offsets has no rows and the
lower of its codes, a poisoned row request carries the address of row 0
and weight 1.0, and a mean bag carries fp32(1/L). The generator stops when
the model's bag codes or its number of contributions differ from what the
streams imply. Only the gradients and the rows that lookups name go into
the case file, so a read of any other beat fails.

===================  =========================================================
Line                 Contents
===================  =========================================================
``mem``, ``rderr``   a beat of the image before the job, a beat whose reads
                     return SLVERR
``job``              the job token fields, and whether the counters are
                     cleared before the job
``timing``           stream gaps, ready shares, read latency kind and the B
                     delays of the job
``bag``, ``row``     the bag tokens and row requests in stream order
``inject``           a ``GRAD_INJECT`` value and the row request it precedes
``dyread``           a gradient read of the model, or one that may be left out
``rowread``          a row read in group order, with the writes of the row
                     that must have their B responses first
``write``, ``data``  a row write in order, with its beats
``status``           the job status of the model
``counters``         the six model counters since the last clear, and the
                     bounds of ``GRAD_STALLS`` and ``GRAD_HOLDS``
===================  =========================================================

The testbench drives the two streams with random gaps and takes direct
reads with a random ready. It splits each read at 4 KB and returns every
burst after 1 to 20 cycles, after 190 to 210 cycles or after either at
random, as the job's latency kind says. Each cycle a port sends one beat of
a due burst picked at random, so bursts of one port interleave, and one
cycle in ten it sends none. A row beat is accepted with a random ready. Each
row gets ``ow_grad_row_done``, in row order, 2 to 30 cycles after its last
beat, or 300 to 600 cycles for a share of the rows in some jobs, or 400
cycles for a row that a later group reads again. The memory takes a row at
its ``ow_grad_row_done``, so a read that does not wait sees the old row.
``GRAD_INJECT`` is modelled as its register, armed until the unit's done
pulse. A flip placed before row request k is written once the unit has been
idle for 64 cycles with the requests before k and their bag tokens taken, so
that the next word written is the one the model flips.

The testbench checks the following:

* Every row write equals the model's next one in address, beat count,
  sample, feature, first and last flags and every word. A mismatch prints
  the case, job and seed with the row address, beat, word, expected and
  got values.
* Every accepted row beat appears on ``grad_hot_upd`` in the same cycle.
* The job status equals the model's, and it comes after the last row.
* Every gradient and row read is one the model makes, with the model's
  beat count, and every read the model needs is issued. A row read is
  issued only once every earlier write of the row in group order has its
  ``ow_grad_row_done``, and never while a write of the row waits for it.
* The six model counters match the model since the last clear.
  ``GRAD_STALLS`` must be zero without a merge and ``GRAD_HOLDS`` zero
  without a row in two groups, and the hold case must see a hold.

A run prints each job, flip and job result as it goes. With ``+trace`` it
also prints every bag token, row request and read that the unit takes.

=======  ==========  =====  ==========  =========  =========
Build    Read ports  D_MAX  GRAD_WORDS  GRAD_SETS  GRAD_WAYS
=======  ==========  =====  ==========  =========  =========
default  2           256    128         64         4
small    1           128    32          8          2
=======  ==========  =====  ==========  =========  =========

Every case runs on both builds with seed 1, and ``TEST_SIZE=full`` runs
seeds 1 to 4.

================  ============================================================
Case              Contents
================  ============================================================
``repeat``        a row repeated back to back and three lookups apart, with no
                  stream gaps, at D = 16 and ``D_MAX``
``close_set``     a set filled past its ways, each close followed at once by
                  a row of the closing group, at D = 16 and 64
``close_words``   more distinct rows at ``D_MAX`` than the words of a group
                  hold, spread over the sets
``halves``        many groups on both halves, hot rows in consecutive groups
``errors``        offsets negative, decreasing and failed, indices out of
                  range and failed, a failed weight, failed gradient and
                  destination row reads
``inject``        flips into new entries and sums, in data and check bits,
                  one bit above the codeword, the same bit twice, and a flip
                  left armed by a job without rows
``inject_sum``    double flips into sums, found at the flush and by the next
                  addition of the row
``hold``          rows in consecutive groups with B held 400 cycles
``empty``         empty mean bags, a job of poisoned bags, a job with no rows
``every_d``       every D of the build, rows and gradients across 4 KB
``modes``         every mode with FP32 and BF16 gradients, hot rows, shared
                  tables, INT64 lists, special values
``stress``        longer jobs with the streams apart, slow ports and late B
``read_stall``    gradient and row reads waiting together on a stalled issuer
``random``        random jobs with faults, flips and timing
================  ============================================================

``read_stall`` found that the unit's read arbiter switched from a waiting
gradient read to a row read while the skid buffer behind it was stalled,
which the skid checker stops. The arbiter now keeps a waiting gradient
read's turn, and every case passes on both builds at seeds 1 to 4
(``make test-grad TEST_SIZE=full``, 112 runs). ``GRAD_KNOWN`` in
``dv/unit/grad/test.mk`` can list a failing run as a known issue, and lists
none. On an empty build folder, ``make test-grad VLT_JOBS=2`` took 117 s of
CPU time (76 s of wall time) on a shared machine, most of it in the two
builds.

The unit test does not cover ``WR_ERR``, which the output writer adds, a
reset in the middle of a job, counter saturation or a clearing write in the
cycle of an increment. ``GRAD_STALLS`` and ``GRAD_HOLDS`` are only bounded,
because the model has no timing. On the small build every close is also a
close by a full set, because its 16 entries of at most two words fill the
32 words exactly, so a close by words alone is tested on the default build
only.

Model test
----------

``make test-model`` checks the set fold against the bit-by-bit form, sum,
mean and weighted coefficients against values worked out by hand, the exact
widening of BF16 gradients, canonical NaN, the ``dY`` addresses, shared
entries of two tables, groups closed by a set and by words with the
lowest-free-way rule, the review case in which ``fp32(fp32(1 + 2^-24) +
2^-24)`` must stay 1.0, each error and its place in the completion entry,
the rejections, every injection case and the write-update.

onnxruntime cross-check
-----------------------

A backward job without errors is checked against a graph that gathers the
bag gradients, scales them and adds them onto the destination rows with
``ScatterND`` and reduction ``add``, from the memory image before the job.
onnxruntime adds the contributions to the row one by one while the engine
sums each group first, so the check is approximate. Each of the k additions
of a row element rounds by at most 2^-24 of the sum of magnitudes in either
order, and the mean coefficient differs from ``g / L`` by at most 2^-23 of
itself, so an element passes within (2k + 4) x 2^-24 of the magnitude sum,
with as many smallest subnormals on top. Elements whose magnitude sum is not
finite are left out and counted. The model test also checks that the
tolerance catches a changed row element.

Measured coverage
=================

The figures below come from the coverage stage of a clean ``.ci/run``
(``make coverage-clean test COVERAGE=1`` and ``make coverage-report``) on
the RTL of commit ``3ed5efa``. The report merged 217 run files: 90 from the
unit test groups and ``test-macros``, 12 from ``test-top``, 75 from the ci
share of ``test-top-directed`` and 35 from that of ``test-top-grad`` on the
three builds, and 5 from ``test-measure`` and ``test-measure-hot``. Every
one of the 143 cover points and covergroup bins was hit. The package
functions, reported only, had 54 of 71 lines (76.1%) and 10 of 20 branches
(50.0%).

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit
     - Lines
     - Branches
   * - cmd
     - 488 of 488 (100%)
     - 227 of 227 (100%)
   * - idx
     - 699 of 699 (100%)
     - 311 of 311 (100%)
   * - issue
     - 157 of 157 (100%)
     - 72 of 72 (100%)
   * - rob
     - 521 of 521 (100%)
     - 166 of 166 (100%)
   * - hot
     - 591 of 592 (99.8%)
     - 256 of 258 (99.2%)
   * - deq
     - 42 of 42 (100%)
     - 27 of 27 (100%)
   * - pool
     - 122 of 122 (100%)
     - 65 of 65 (100%)
   * - spad
     - 149 of 149 (100%)
     - 61 of 61 (100%)
   * - ia
     - 280 of 280 (100%)
     - 90 of 90 (100%)
   * - flat
     - 158 of 158 (100%)
     - 73 of 73 (100%)
   * - ow
     - 199 of 199 (100%)
     - 127 of 127 (100%)
   * - grad
     - 804 of 807 (99.6%)
     - 346 of 349 (99.1%)
   * - fp
     - 143 of 143 (100%)
     - 90 of 90 (100%)
   * - prims
     - 158 of 158 (100%)
     - 84 of 84 (100%)
   * - total
     - 4,511 of 4,515 (99.9%)
     - 1,995 of 2,000 (99.8%)

The six missed points of ``fsh_grad`` are the saturation of a counter and
of the two carries of the accumulator's ECC counts, which no test counts up
to, and the body of a pipeline loop of the flush engine that is empty at
its present depth of one stage. The three missed points of ``fsh_hot``
are the saturation of a cache counter, which no test counts up to, and the
default item of the fill engine's entry state register, which holds only
listed states. None of these points is excluded. ``fsh_top`` has no points
of its own, and the packages are reported only, as described above.

The exclusions remove 27 points. Without them (``make coverage-report``
with an empty ``COV_EXCLUSIONS`` file), the same run files give 4,514 of
4,532 lines (99.6%) and 1,999 of 2,010 branches (99.5%), and the lowest
unit is ``flat`` with 158 of 167 lines (94.6%).

Cost of coverage
----------------

A coverage build costs more CPU time than a plain one. ``make test-ia``
took 203 s of CPU time plain and 273 s with ``COVERAGE=1`` (three testbench
builds and their runs). The run-once code of every Verilator build
(constructors, initial blocks and the coverage point tables) is compiled at
``-O0``. The coverage build of the default ``tb_top`` took 325 s of CPU
time against 209 s plain, and the coverage build of the small one 246 s.
Before the run-once code was compiled at ``-O0``, the coverage build of the
small ``tb_top`` took 1,415 s, and those of the default and mid builds were
stopped after more than 5,700 s and 2,100 s. These figures were taken on a
shared, loaded machine, so they compare with each other but not with
another machine.

CPU time of the top-level groups
--------------------------------

The ``tb_top`` builds take most of the CPU time of the top-level groups. A
CI run makes four of them and none twice: the instrumented default, small
and mid builds, which ``test-top``, ``test-top-directed`` and the
measurements share, and the plain default build on the macro models for
``test-top-macros``. In ``make test-top`` with coverage, Verilator itself
took 72 s of CPU time for the three builds, their C++ compile about 580 s
and the twelve runs with their case generation about 120 s. For the
default build, the two grouped files of model code compiled at ``-O1`` took
144 s and the run-once code at ``-O0`` 67 s. At ``-O0`` the model code
compiled in 83 s, but a random job of the default build then ran 4.2 times
as long, so every build keeps ``-O1``. An instrumented run also spends about
0.7 s of CPU time registering its coverage points before its first cycle.

Importing NumPy and ml_dtypes took about 1 s of CPU time for every case,
most of the generator's time for a small directed case such as
``starve_d16``. The generator therefore writes all cases of ``make
test-top``, and each build's cases of ``make test-top-directed``, in one
process (``fsh_gen.py --batch``). It wrote the same files as one process per
case for seven directed cases and two random jobs.

The ci share of ``make test-top-directed`` leaves out the small-build runs
of ``starve_d16``, ``long_bag_first_d64``, ``mean_then_weighted``,
``offset_decerr``, ``bf16_d80_unaligned``, ``empty_bag_mean``,
``slverr_last_row``, ``desc_err_behind_held_b``, ``cq_full``,
``quantized``, ``ecc_clean``, ``stray_after_reset``, ``cycle_stamps``,
``stop_idle_reset``, ``fp8_specials``, ``fp8_nan_review``,
``fp8_all_formats`` and seven ``hot_*`` cases. The small-build runs that
stay were picked from the coverage files of a full-size run, one file per
run, so that the merged points of the group, with each build's points
apart, are those of the full size. ``make test-top`` is not sized, because
eight of its nine random jobs each hit coverage points that no other run of
the group hits.

The figures below are the user and system CPU time of ``make COVERAGE=1
VLT_JOBS=2 test-<group>`` (``test-top`` first, on an empty build folder),
one run of each, on a shared machine with a load of about 20 on six cores.
They compare with each other but not with another machine.

======================  ==========  =========
Group                   Before (s)  After (s)
======================  ==========  =========
``test-top``            772         774
``test-top-directed``   459         253
``test-measure``        40          36
``test-measure-hot``    15          11
``test-top-macros``     297         275
total                   1,583       1,348
======================  ==========  =========

Only ``test-top-directed`` changed its runs. The other differences come
from the generator's start and from the load of the machine.

At full size (``TEST_SIZE=full``), ``make test-top-directed`` has 99 runs.
On builds made by ``make test-top``, the 91 of them other than the eight
counter clear and stray response runs passed in 288 s of CPU time. Those
eight also run in the ci share.

Every ``tb_top`` build, the one on the macro models included, also gets the
two build options of the unit tests (``TOP_VLT`` in ``dv/top/test.mk``):

* ``--unroll-count 4``, so that constant loops stay rolled in the C++, in
  the RTL as well as in the testbench
* the control file ``dv/top/top.vlt``, which leaves the files in ``dv/`` out
  of line and branch coverage

Verilator 5.052 keeps the cover points and covergroup bins of a file whose
coverage is turned off by a control file, and only drops their source line
list, so ``tb_top`` and the bound checkers still count all of their cover
points. The C++ stays at ``-O1``. The generated C++ shrank from 55.1 to
46.9 MB on the instrumented default build, from 36.5 to 28.9 MB on the small
build, from 36.6 to 29.3 MB on the mid build and from 67.9 to 48.1 MB on the
plain build on the macro models. Verilator itself took 57 s of CPU time for
the three instrumented builds instead of 68 s.

The figures below are the user and system CPU time of one ``make COVERAGE=1
VLT_JOBS=2 TOP_BUILD_JOBS=1 test-<group>`` each, in the order of the table
on an empty build folder, without ccache, before and after the change, on a
shared machine with a load of about 11 on six cores. The measurement groups
run on the builds that ``test-top`` made.

======================  ==========  =========
Group                   Before (s)  After (s)
======================  ==========  =========
``test-top``            678         609
``test-top-directed``   196         185
``test-measure``        30          29
``test-measure-hot``    11          11
``test-top-macros``     253         214
total                   1,169       1,048
======================  ==========  =========

The change saves about 70 s of CPU time in ``test-top`` and 40 s in
``test-top-macros``, while the other groups only run on the shared builds.
Every run passed in both, the runs of ``test-top`` printed the same logs
apart from their paths and times, and the measurements gave the same
figures (0.984 into the pooling unit and 0.986 at the read ports for BF16
gather, 1280.7 cycles per sample for the overlap, 0.978 for gather with
hits). For ``test-top``, ``test-top-directed``,
``test-measure`` and ``test-measure-hot``, the coverage files of each
group alone, merged and folded as ``make coverage-report`` folds them, hit
the same RTL lines, branches and cover points before and after the change.
``test-top-macros`` runs without coverage.

Build options of the unit tests
-------------------------------

The unit testbenches call their model and memory tasks from many places.
Verilator inlines every call and unrolls the constant loops of the inlined
code, so the testbench of the hot-row cache came to 53 MB of C++ and that of
the reorder buffer to 25 MB. Their runs take seconds, and nearly all of the
CPU time of these groups went into the C++ compile. The groups below are
therefore built with these changes to the Verilator flags:

* ``--unroll-count 4``, so that the testbench's loops stay rolled
* C++ at ``-O0`` (``test-hot``, ``test-cmd``) or ``-O1`` (``test-rob``,
  ``test-rob_gather``, ``test-pool``, ``test-macros``) instead of ``-O2``
* a control file in the test's folder that leaves the testbench's own files
  (and the macro models) out of line coverage, because the report counts
  only the files in ``rtl/``

The seeds, runs and checks are unchanged. Every run of these groups printed
the same log as before apart from Verilator's time report and the path of
its vector file, and hit the same RTL line and branch points and the same
cover points. ``tb_hot`` still counts its 61 scenarios and fails on any
that is never reached.

The figures below are the CPU time (user and system) of one
``make test-<group> COVERAGE=1 VLT_JOBS=2`` each, before and after the
change, without ccache, on a shared and loaded machine. The builds are the
Verilator runs with their C++ compile, and the lint steps of
``test-macros`` (62 s in both runs) count in its total only. CI compiles through
ccache, so there ``test-rob_gather`` takes its build from the cache that
``test-rob`` filled.

==============  =======  =======  =======  =======  ======  ======
Group           Total              Builds           Runs
--------------  ----------------  ----------------  --------------
\               before   after    before   after    before  after
==============  =======  =======  =======  =======  ======  ======
``hot``         1,257 s  316 s    1,252 s  284 s    4 s     32 s
``cmd``         441 s    204 s    434 s    155 s    6 s     49 s
``rob``         464 s    143 s    446 s    132 s    18 s    11 s
``rob_gather``  207 s    84 s     205 s    83 s     1.4 s   0.5 s
``pool``        187 s    135 s    166 s    110 s    15 s    18 s
``macros``      159 s    148 s    96 s     81 s     1.2 s   2.7 s
==============  =======  =======  =======  =======  ======  ======

At ``-O0`` the runs of ``tb_hot`` and ``tb_cmd`` take five to twelve times
as long as at ``-O2``, which their short runs afford. The runs of ``tb_rob`` at
``-O0`` took nine to ten times as long as at ``-O1``, so that testbench is
built at ``-O1``. With ccache, as in CI, ``make test-rob`` took 131 s and a
``make test-rob_gather`` after it 7 s, because every compile of the second
was found in the cache. One ``make coverage-clean test COVERAGE=1`` of these
six groups alone, through an empty ccache with two groups at a time, took
252 s (``hot``), 169 s (``cmd``), 137 s (``rob``), 8 s (``rob_gather``),
132 s (``pool``) and 133 s (``macros``), 831 s in all, and hit the same
points as the six runs before the change.

The other unit groups keep their flags. The C++ of ``tb_ia`` (already at
``-O0``) is mostly that of the array, which rolled loops hardly shrink, and
``test-idx`` spends most of its time in its eleven runs. With the same flags at
``-O1``, ``make test-idx COVERAGE=1`` took 136 s before and after, because
its runs slowed by as much as its builds gained.

Mutant rows
===========

``make mutants`` applies each row of ``dv/mutants/table.tsv`` to a copy of
the RTL and runs the test that the row names until its first failing check.
The rows are deliberate test bugs and never enter the product. A row is
killed when its test fails a check, when an assertion of a bound checker
fires or when the testbench's cycle watchdog ends the run. A row that does
not build and a run stopped by the wall-clock time-out are not kills, and
the run fails on them. A run that ends without a failing check, for example
when make, a reference model or a case generator fails, is no kill either.
It is reported as a row without a verdict, and the run fails. You can run
some of the rows by listing them:

.. code-block:: sh

   make mutants MUTANT_IDS="m35 m36 m37"

The last column of the table, ``start``, names the part of the test that
kills the row, as make variables of its test group (``IA_BUILDS=n16`` for
the N = 16 build of the interaction array test, ``POOL_SEEDS=1`` for the
first seed of the pooling test). That part runs first. When it passes, the
whole test runs, and the row is a survivor only if that passes too. A row
with ``-`` runs its whole test, either because the test's first run kills it
or because it is a listed survivor.

Mutant runs compile their testbenches with ``OPT_FAST=-O0``, because the C++
compile took most of a row's time and most rows end within a few thousand
cycles. The reorder buffer and pooling tests give ``OPT_FAST=-O1`` in their
own flags, which come after ``MUTANT_VLT_FLAGS`` on the Verilator command
line, so their rows compile at ``-O1``. Where a test has more than one row, Verilator splits the C++ into eight
files (``--output-groups 8``) instead of the two that ``VLT_JOBS`` gives.
Every row after the first of its test then recompiles only the files that
hold the module it changed and takes the rest from ccache. One file a module
(``--output-groups 0``) was tried and took more CPU time, because every file
parses the same headers. Both
options reach the builds through ``MUTANT_VLT_FLAGS``, which is empty in
every other run, so the test groups build as before.

New rows are drawn with ``dv/mutants/draw.sh COUNT SEED SINCE``. The script
picks lines with ``shuf``, spread evenly over the units and alternating
between control and data lines, and applies the first operator of its fixed
list that the line holds. With ``SINCE`` it draws only from lines changed
since that revision. ``DRAW_UNITS`` replaces the list of units, so that a
draw can spread over the parts of one unit (``hot_fill`` names
``rtl/fsh_hot_fill.sv`` and ``rtl/fsh_hot_fill_*.sv``). The script leaves out
the guard of an elaboration check, because the inverted guard fires on every
build. A later draw only adds rows.

The table holds 39 rows. Two more rows were removed because they do not
build (``dv/mutants/removed.tsv``), one of the first draw and one of the
draw from the cache's parts. 34 rows are killed, three are proved
equivalent and two are waived, as the known issues list.

Rows of the hot-row cache
-------------------------

Three rows were drawn with ``dv/mutants/draw.sh 3 hot-row-cache e5128c3``
from the lines that the pinned hot-row cache added or changed, after the
fill engine was split into its list, entry and row modules. Revision
``e5128c3`` is the one before the cache's first commit, so the candidates
were every line of ``fsh_hot`` and its submodules and the changed lines of
the command processor, index fetch, issuer and reorder buffer. A run of
``make mutants`` with ``MUTANT_IDS="m35 m36 m37"`` killed all three in
592 s of wall time on a shared machine.

====  ======================================  ===================================
Row   Fault                                   Killed by
====  ======================================  ===================================
m35   ``fsh_idx_row`` marks every table row   ``test-idx``, whose model expects
      for a lookup, whatever the job's        no lookup for a job without
      ``flags[6]``                            ``flags[6]``
m36   ``fsh_issue`` queues hit and poisoned   ``test-rob``, through the issuer
      rows for a read port                    checker's assertion that no hit row
                                              is queued for a port
m37   ``fsh_hot_lookup`` accepts a request    ``test-hot``, which sees a row
      whenever it is ready, without valid     request pass with none expected
====  ======================================  ===================================

Rows of the cache's parts
-------------------------

Three rows were drawn with ``DRAW_UNITS="hot_fill hot_tags hot_data"
dv/mutants/draw.sh 3 hot-fill-tags-data`` from the fill engine
(``rtl/fsh_hot_fill*.sv``), the tag store and the data store, one from each
and two of them in control lines. The tag store's row, m39, inverted the
guard of its ``HOT_SETS`` check and did not build, so it went to the removed
rows, and ``dv/mutants/draw.sh 1 hot-fill-tags-data-2`` with the same units
drew m41 in its place. Each draw was committed before its rows ran.

====  ======================================  ===================================
Row   Fault                                   Result
====  ======================================  ===================================
m38   ``fsh_hot_fill`` gives all ones         equivalent, proved by ``make
      instead of zero as the free tag when    mutants-equiv``, because the free
      no control-read tag is free             tag is read only when a tag is free
m40   ``fsh_hot_data`` counts a checked       killed by ``test-hot``, whose model
      codeword as uncorrected when it holds   expects no uncorrected error after
      no double error                         reset
m41   ``fsh_hot_tags`` counts an entry made   killed by ``test-hot``, through the
      valid as one fewer instead of one more  cache checker's assertion that the
                                              entry count equals the valid bits
====  ======================================  ===================================

``make mutants`` with ``MUTANT_IDS="m40 m41"`` killed both in the first
build and seed of ``test-hot``, each in 34 s of wall time and under 60 s of
CPU time. m38 survived the whole of ``test-hot`` in 232 s of CPU time, and
``make mutants-equiv EQUIV_ROWS=m38`` proved it equivalent on the four
builds in 49 s of wall time and 52 s of CPU time. That proof reads
``fsh_hot_fill`` with its list reader, entry pipeline and row tracker as
black boxes, and it leaves the free tag and the issue enable unmatched, so
that the partition that reads the free tag also holds the rule that it is
read only when a tag is free.

A full ``make mutants`` run before the rows of the cache's parts were
drawn, with ``MUTANT_JOBS=2`` and an empty compiler cache, killed all 32 rows at the start part or first
run that the table names and left the four listed survivors. It took 2,032 s
of CPU time (user and sys) on a shared, heavily loaded machine, and the rows'
own figures add up to 2,001 s. The same run with one C++ file a module took
2,323 s, and the mutant stage of the last six-core CI run, before the start
column and the mutant compile options, took 2,814 s. The first row of each
test and the survivors' whole-test runs build their testbenches from an
empty cache, and of the run's 1,252 C++ compiles, 671 came from the cache.

========  ========  =====================================================
Tests     CPU (s)   Rows, each with its CPU time in seconds
========  ========  =====================================================
cmd       174       m1 99, m2 66, m3 9
idx       119       m4 54, m5 24, m6 17, m32 13, m35 11
rob       620       m8 143, m9 261 (survivor), m10 20, m11 79, m12 18,
                    m33 17, m36 82
pool      394       m13 76, m14 63, m15 115 (survivor), m16 23, m17 74,
                    m18 21, m34 22
spad      52        m19 16, m20 16, m21 20
ia        305       m22 90, m24 180 (survivor), m31 35
flat      51        m25 16, m26 17, m27 18
ow        21        m28 8 (survivor), m29 6, m30 7
hot       140       m37 140
top-case  125       m7 125 (``small/stray_after_reset``)
========  ========  =====================================================

Murphi models
=============

The ordering rules of the reorder buffer and of the backward job are
model-checked with rumur before and beside their RTL. ``make model BUILD=...``
generates each model, compiles it with ``-O2 -mcx16`` and checks it with a
limit of 300 s, and fails on a missing tool, a compile error, a time-out or
an error trace. ``MODEL_THREADS`` sets the checker's threads (0, the
default, takes every hardware thread), and ``MODELS`` selects the models.

==========================  ==========  ===============  =================
Model                       States      Rules fired      Time (2 threads)
==========================  ==========  ===============  =================
``issue_rob_messages``      1,046,592   7,700,040        61 s
``rob_release``             2,928,636   \-               over 300 s
``grad_pipeline``           4,825,872   12,539,248       136 s
==========================  ==========  ===============  =================

The times are those of ``make model MODEL_THREADS=2`` on a shared machine
with a load of 6 to 12 on eight cores. ``rob_release`` reached the limit
after 2.42 million of its 2.93 million states there, so you must give it
more threads. Its state count and its time of about 3 min on eight
threads were recorded before the backward models were added and were not
taken again.

The message and release models are described on the reorder buffer page
(section Murphi models).

Gradient pipeline model
-----------------------

``grad_pipeline`` is a cycle model of the gradient unit from the row
request to the B response of the row write. It has two halves, two sets of
two ways, three accumulator words a half, four destination rows (three in
set 0 and one in set 1) and a job of up to five contributions, with a row of
one word or of two words chosen at the start. Each cycle can take a row
request or the end of the job's last bag, the R data of one row slot and
the B response of one row write, so every arrival time and order is tried.

The accumulator value is abstract. Each word holds the number of the last
contribution added to it, and each memory row the number of the last group
written to it, so an add that skips a contribution, adds one twice or
adds one in another entry is caught at once. A reference applies the
order rule to every contribution as it arrives and gives the group and
entry it belongs to. The model checks the following:

* every contribution is added exactly once, in order, to the entry of its
  row in the group the order rule gives it,
* no two valid entries of a half hold one row, and the fill pointer
  follows the entries,
* a flush reads every word after its last write, and hands the rows over
  in allocation order and the groups in order,
* a row read sees the write of the row's previous group, so every row's
  final value is its groups' sums applied in order (no lost update),
* the completion follows every B response, and no state other than the
  completed job is stuck (rumur's deadlock check).

Eleven cover points must be hit, among them a replay of a hit on the
closed group, a hit waiting for a new entry's write, a forwarded tag
replacing a stale one, a close waiting for the close of the other half, a
row read held for a B response and a job of four groups.

The model fixes these depths and rules, which the RTL must match:

=================================  ===============================================
Item                               Value
=================================  ===============================================
tag read                           1 cycle, then compare and accumulator issue in
                                   the next cycle
close                              squashes the one request in the tag-read stage,
                                   which reads the new half in the next cycle
read-add-write loop                read in cycle t, data at t + 3 (``GRAD_ACC_RD_LAT``),
                                   adder t + 3 to t + 6 (``FP_ADD_STAGES``), write in
                                   cycle t + 7, next read of the word at t + 8
new-entry write                    through the same 7-cycle line, so the write port
                                   never takes two writes in a cycle
hazard stall                       a word with any write in the line, new entry or
                                   sum, is not read
forwarding                         the last allocation replaces the read tag of its
                                   way and is kept in the compare register while the
                                   compare stalls
half reuse                         not while the collect side's own close of that
                                   half waits for the loop, nor before
                                   ``half_free`` rises after the half's last
                                   accumulator read
close                              sent once no write into its half is in the line
flush walk                         the next group is walked once the previous
                                   group's last row read is issued
flush add                          list read 1 cycle, accumulator read 3, adder 4,
                                   hand-over 7 cycles after the accumulator read
read hold                          while a row slot holds the address, from its
                                   read to the B response of its write
=================================  ===============================================

The model leaves out the bag stage, the ``dY`` reads and the multipliers
(a contribution is a row request that reaches the lookup stage), poisoned
lookups, row errors, ECC and the poison flags, the counters, the issuer's
acceptance of a row read (taken at once) and output writer backpressure
(it takes a beat every cycle). It has three row slots. Memory takes a row
read at its issue and a row write at its B response, which gives the read
hold the widest window.

Each of the following changes, made on a copy, makes the model fail.

==================================  ==============================================
Change                              Failure
==================================  ==============================================
no replay after a close             contribution in the wrong group
no hazard stall, or one that        read of a word not yet written
covers read-add-write words only
forwarded tag ORed with the RAM's   two ways hold one row
no forwarding                       new entry for a row the group holds
no read hold                        lost update
read hold from hand-over only       lost update
half reused on ``half_free``        the flush reads an entry list already cleared
alone
close sent before the loop drains   flush of a word not written
``half_free`` never raised          deadlock
==================================  ==============================================

Changes to the message model that it catches: a second burst of a split
direct read landing at the first burst's beat, a landing slot freed after
its first beat, and row reservations allowed in a backward job.

Directed cases from the models
------------------------------

Each counterexample of the models is a directed top-level case. Rows X, Y
and Z share a set of the mid build (``grad_set_fold`` of their addresses
is equal) and W lies in another set. D is 64, so a row is one word, the
mode is sum and every lookup contributes. The expected rows come from the
reference model.

==========================  ===================================================
Case                        Contents
==========================  ===================================================
``grad_replay_hit``         a bag listing X Y Z X. Z closes group 0 with X and Y,
                            and the X right behind it opens an entry of group 1.
                            Repeat with one and two lookups of W between Z and X
``grad_repeat_row``         a bag listing X eight times, then X with 1 to 8
                            lookups of other rows between its repeats. Every
                            repeat waits for the previous write of X, new entry
                            or sum, and X holds one entry
``grad_close_twice``        a bag listing X Y Z X Y back to back. Group 1 closes
                            two cycles after group 0, while group 0's close
                            still waits for the loop, and the collect side must
                            wait for group 0's flush before it reuses the half.
                            ``GRAD_GROUPS`` is 3
``grad_stale_tag``          rows A, B, C of set s and E, F, G of set t, a bag
                            listing A B E F G E F B A. Group 2 reuses the half of
                            group 0, B takes way 0 of set s, whose stale tag is A,
                            and A in the next cycle must open its own entry
``grad_hold_ow``            a bag listing X Y Z Y X Y, so Y is in three
                            consecutive groups, with R data returned at once and
                            every B response held 500 cycles. Each read of Y waits
                            for the previous write's B, and ``GRAD_HOLDS`` is
                            nonzero
``grad_hold_in_flight``     a bag listing X Y Z Y X, with the R data of group 0's
                            Y held 300 cycles, other R data returned at once and
                            B held 300 cycles. Y is entry 1 of groups 0 and 1, and
                            group 1 reads Y before group 0's Y is handed over, so
                            the hold must cover the slot from its read
``grad_one_lookup``         a job of one lookup, and a job whose last lookup
                            repeats the one before. The flush must read the
                            words after their loop writes
``grad_reset_direct``       a reset with ``dY`` and destination row reads
                            outstanding, one of them split at 4 KB, then a
                            gather and a backward job. No ``PROTO_ERR``, every
                            ID is free and both jobs are exact
``grad_split_rows``         D = 256 with destination rows and ``dY`` vectors
                            across a 4 KB page, R beats of the second burst
                            returned before the first
``grad_barrier``            a backward job rung right behind a gather whose R
                            data are held 1,000 cycles. No direct read is issued
                            before the gather's completion entry is written
==========================  ===================================================
