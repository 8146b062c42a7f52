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

``COVERAGE=1`` adds ``--coverage-line --coverage-user`` to the Verilator
flags and ``+verilator+coverage+file+`` with a new file name to every
simulation run. Each testbench is built once, with coverage, so you should
not mix coverage and plain builds in one build folder. Testbenches that are
kept as file targets (the floating-point and index fetch tests) are rebuilt
when the Verilator flags change.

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
unit and of the total. The report fails when a unit or the total is below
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
     - HITS:c_pool_empty_mean
   * - ``c_idx_empty_bag``
     - idx
     - a bag token with no rows and no poison leaves the index fetch
     - HITS:c_idx_empty_bag
   * - ``c_idx_index_eq_rows``
     - idx_row
     - an index equal to the table's row count is range-checked
     - HITS:c_idx_index_eq_rows
   * - ``c_idx_index_negative``
     - idx_row
     - a negative index is range-checked
     - HITS:c_idx_index_negative
   * - ``c_rob_err_last_row_after_next``
     - rob
     - the last row of a bag completes with a read error after every row of
       the next bag with rows has completed
     - HITS:c_rob_err_last_row_after_next
   * - ``c_ia_start_f2``
     - ia
     - a sample with F = 2 starts
     - HITS:c_ia_start_f2
   * - ``c_ia_start_f_not_multiple``
     - ia
     - a sample with F above N and F mod N of 2 or more starts
     - HITS:c_ia_start_f_not_multiple
   * - ``c_rd_reset_outstanding``
     - axi_rd
     - ``rst_n`` is asserted while a read burst has not returned its last beat
     - HITS:c_rd_reset_outstanding
   * - ``c_wr_reset_outstanding``
     - axi_wr
     - ``rst_n`` is asserted while a write burst waits for its response
     - HITS:c_wr_reset_outstanding
   * - ``c_rob_stray``
     - rob
     - an R beat with no burst outstanding is dropped and flagged
     - HITS:c_rob_stray
   * - ``c_ow_stray``
     - ow
     - a B response with no write waiting is dropped and flagged
     - HITS:c_ow_stray

Design review cases
-------------------

Every finding of the design review has at least one point. The finding is
named by its failing case.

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
     - HITS:c_win_wait_slot
   * - ``c_pool_min_spacing_bf16_d128``
     - pool
     - BF16 at D = 128: a piece enters an accumulator half exactly
       ``FP_ADD_STAGES`` enabled cycles after the previous one
     - HITS:c_pool_min_spacing_bf16_d128
   * - ``c_ia_rd_masked``
     - ia
     - F = 2 after reset: a scratchpad read leaves out the features at or
       above F
     - HITS:c_ia_rd_masked
   * - ``c_ia_start_f_mod_n_1``
     - ia
     - F = 17 at N = 16: a sample with F above N and F mod N = 1 starts, so
       the last diagonal tile is skipped
     - HITS:c_ia_start_f_mod_n_1
   * - ``c_ow_reject_behind_b``
     - ow
     - a rejected job ends while writes of an earlier job wait for their
       responses
     - HITS:c_ow_reject_behind_b
   * - ``c_spad_start_next_job``
     - spad
     - the first sample of a job starts behind the last sample of the
       previous job
     - HITS:c_spad_start_next_job
   * - ``c_cmd_table_load_overlap``
     - cmd
     - back-to-back jobs: a table array is loaded into one half of the table
       RAM while the job in the other half runs
     - HITS:c_cmd_table_load_overlap
   * - ``c_rob_two_ports_done``
     - rob
     - both read ports complete a row in one cycle while the issuer
       allocates and release reads a piece
     - HITS:c_rob_two_ports_done
   * - ``c_cmd_cq_reserved``
     - cmd
     - jobs in flight and completion entries together fill the completion
       queue, so no descriptor is fetched
     - HITS:c_cmd_cq_reserved
   * - ``c_idx_offset_decreasing``
     - idx
     - a bag's offsets decrease
     - HITS:c_idx_offset_decreasing
   * - ``c_win_final_held``
     - rob_win
     - F = 2, D = 64: the piece that completes a sample is held until the
       earlier samples are written
     - HITS:c_win_final_held
   * - ``c_win_wait_mean_behind_wsum``
     - rob_win
     - a mean bag waits for a weighted-sum bag to leave the accumulators
     - HITS:c_win_wait_mean_behind_wsum
   * - ``c_win_wait_wsum_behind_mean``
     - rob_win
     - a weighted-sum bag waits for a mean bag to leave the accumulators
     - HITS:c_win_wait_wsum_behind_mean
   * - ``c_win_wait_mult_drain``
     - rob_win
     - a weighted-sum bag waits for the mean multiply to drain
     - HITS:c_win_wait_mult_drain
   * - ``c_win_wait_acc_d_change``
     - rob_win
     - D changes between jobs: a bag waits for accumulators and needs a
       different number of them than the bag admitted before it
     - HITS:c_win_wait_acc_d_change
   * - ``c_idx_offset_rd_err``
     - idx
     - an offset read returns SLVERR or DECERR
     - HITS:c_idx_offset_rd_err
   * - ``c_win_three_beats_bf16_d80``
     - rob_win
     - BF16 at D = 80: a released piece reads three beats
     - HITS:c_win_three_beats_bf16_d80
   * - ``c_rob_rd_err_after_later_range``
     - rob
     - a piece with a read error is released after a piece with an index
       range error of the next sample
     - HITS:c_rob_rd_err_after_later_range

Formats, modes and errors
-------------------------

``cg_pool_format_mode`` samples every piece with rows that enters the
pooling unit. It has a bin for each of the five table formats, each of the
three pooling modes and each of their 15 pairs.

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
     - every format with every pooling mode
     - HITS:cg_pool_format_mode
   * - ``cg_cmd_errors``
     - cmd
     - every error code in a job end
     - HITS:cg_cmd_errors
   * - ``c_idx_offset_out_of_range``
     - idx
     - an offset is negative or at or above 2^32
     - HITS:c_idx_offset_out_of_range
   * - ``c_idx_index_rd_err``
     - idx_row
     - an index comes from a failed read
     - HITS:c_idx_index_rd_err
   * - ``c_idx_weight_rd_err``
     - idx_row
     - a weight comes from a failed read
     - HITS:c_idx_weight_rd_err
   * - ``c_spad_ecc_ue``
     - spad
     - a scratchpad read finds a double-bit error
     - HITS:c_spad_ecc_ue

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
     - HITS:c_issue_page_split
   * - ``c_ow_page_split``
     - ow
     - a write burst is cut short at a 4 KB boundary
     - HITS:c_ow_page_split
   * - ``c_cmd_cq_full``
     - cmd
     - the completion queue holds 16 entries
     - HITS:c_cmd_cq_full
   * - ``c_cmd_jobs_max``
     - cmd
     - four jobs are in flight
     - HITS:c_cmd_jobs_max
   * - ``c_ow_b_wait_max``
     - ow
     - 32 write bursts wait for their responses
     - HITS:c_ow_b_wait_max
   * - ``c_spad_both_slots_busy``
     - spad
     - a vector is written into one scratchpad slot while the interaction
       array reads the other
     - HITS:c_spad_both_slots_busy
   * - ``c_flat_both_slots_busy``
     - flat
     - both output buffer slots hold a sample
     - HITS:c_flat_both_slots_busy
   * - ``c_spad_gate_held_flat``
     - spad
     - the write that completes a sample is held because no output buffer
       slot is free
     - HITS:c_spad_gate_held_flat
   * - ``c_spad_gate_held_ia``
     - spad
     - the write that completes a sample is held because the sequencer is
       still busy
     - HITS:c_spad_gate_held_ia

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
     - HITS:c_pool_interleave_d64
   * - ``c_pool_interleave_d128``
     - pool
     - D from 80 to 128: pieces of two bags in the loop
     - HITS:c_pool_interleave_d128
   * - ``c_pool_interleave_d256``
     - pool
     - D above 128: three or more pieces of one bag in the loop
     - HITS:c_pool_interleave_d256
