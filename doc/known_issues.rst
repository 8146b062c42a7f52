============
Known issues
============

This list holds every failing test, missed or unmeasured target, feature
not yet built and weakness found so far, one line each with its reason. A
release has none of the data-corruption or hang entries.

Timing and sign-off
===================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Post-synthesis timing leaves out wires, clock skew, hold, the fast
       corner and the reset
     - Timing is taken before placement with an ideal clock and no wires.
       High-fanout nets are buffered for slew and capacitance only, so the
       buffer trees of the pooling enable and the wide operand nets carry no
       wire delay across a unit of about 600,000 cells. No placed figure
       exists for the pooling enable at full width. Setup from ``rst_n`` and from the reset
       synchronizer and recovery on every asynchronous pin are cut. The
       reset also feeds data logic in ``fsh_cmd`` and ``fsh_ow`` with a
       fanout of about 4,300, which must be timed after placement. The
       fakeram libraries have one corner.
   * - ``fsh_deq``, ``fsh_pool``, ``fsh_ia`` and ``fsh_grad`` are timed from part netlists
     - Their FP32 multipliers, adders and PEs are synthesized alone and
       linked, so no logic is optimized across a part boundary. Buffers are
       added after linking.
   * - RAM macro inputs rely on falling-edge copies for hold
     - Clock tree synthesis gives the macro clock pins a shallow tree with
       long wires, so at the fast corner a macro is clocked up to about
       120 ps later than the flops that drive it, while the macros ask 50 ps
       of hold. Both RAM wrappers therefore drive their macro pins from
       falling-edge copies. In the runs where the outputs carry a hold
       requirement as well, the repair after clock tree synthesis inserted
       806 hold buffers in ``flat`` and 1,297 in ``rob_rport``, the latter
       on its earlier settings (``make pnr-run-flat``,
       ``make pnr-run-rob_rport``).
       With the macro pins driven straight from the user's flops, ``flat``
       had needed 6,625 and ``rob_rport`` 14,602. The copies leave half a
       period for the logic in front of a single-port wrapper. ``fsh_spad``
       has 342.5 ps of slack at the slow corner after synthesis
       (``make synth-fsh_spad``).
   * - Hold slack at the fast corner is thin
     - Hold is repaired with a 20 ps margin, and the detailed route takes
       some of it back. ``cmd`` ends at 9.2 ps of fast-corner hold, at its
       output ``cmd_hot_job[33]``, ``hot_fill`` at 13.5 ps, ``spad`` at
       14.5 ps and ``idx_walk`` at 14.8 ps, and the other runs between 15.4
       and 29.8 ps (column BC hold of the README's layout table). Only the worst
       endpoint of ``cmd`` was read. A larger run can lose more.
   * - ``make pnr`` fails
     - The runs of the README's layout table pass with every output at a
       minimum delay of -50 ps, but ``make pnr-check`` over all of
       ``PNR_RUNS`` fails for the reasons below, and ``make pnr`` as one
       command was not run from a clean checkout after its runs were
       started side by side.

       * The cache's parent run ``hot`` (7,772 cells of its own after
         synthesis, with its four data banks and four other parts as blocks
         on a die of 530 µm square) was stopped after two hours and 13
         minutes in the extra congestion iterations of global route, at the
         20th of 30, so no figure after routing exists. The cause was not
         found. The children block M1 to M6 over their whole area, so the
         parent crosses them on M7 alone and routes everything else through
         the 2 µm channels of the default halo between them.
       * The reorder buffer's parent run ``rob`` holds 62,685 cells and 4
         macros of its own logic after synthesis (``make pnr-synth-rob``),
         past what a run routes on a machine of 24 GB, and needs
         ``rob_rport``, which routes only alone.
       * The parent runs ``idx`` and ``grad_sum`` (38,243 cells and 8 macros
         of its own, ``make pnr-synth-grad_sum``) have not been laid out.
       * The last run of ``grad_land`` (22,788 cells and 32 macros after
         synthesis, 6 µm halos at 30% utilization) ended global route
         without overflow at 13.9% average use, but its first detailed-route
         iteration held 14.7 GB with two threads and had 3,038 violations at
         60%, and it was stopped there to leave memory for ``make synth``.
         The three runs before it had 2 µm halos at 40%. Two were stopped
         in the extra congestion iterations of global route, and the third
         kept an overflow of 7 after all 30 of them.
       * The one run of ``grad_wtab`` (29,879 cells after synthesis) had
         +494.0 ps of setup slack at the slow corner after global route and
         was stopped at 60% of its second detailed-route iteration (4,122
         violations, 10.4 GB peak with four threads). ``grad_bag`` (34,485
         cells and 32 macros at one read port, ``make pnr-synth-grad_bag``)
         has not been laid out.
       * ``rob_rport`` was laid out before child runs were limited to M6
         and has not been laid out again since.
       * The modules ``fsh_grad_collect``, ``fsh_grad_flush`` and ``fsh_grad``
         have no run, because their children are laid out at reduced sizes
         that their parents do not pass, so the check finds 6 modules under
         ``fsh_top`` without a layout: those three and the FIFO, RAM wrapper
         and skid buffer that the flush side and ``fsh_grad`` hold
         themselves.
   * - Two runs need most of the machine's memory
     - ``rob_rport`` peaked at 22.9 GB in detailed routing with three
       threads and ``spad`` at 15.3 GB, on a machine with 24 GB. The runs
       of ``spad`` that shared the machine with another detailed route
       were stopped by the out-of-memory killer at 10.0 and 14.1 GB.
       ``make pnr`` runs ``rob_rport`` alone and lets only a run of up to
       4 GB share the machine with ``spad``, both with three routing
       threads. Its memory reservations are estimates (about 0.5 GB for
       every 1,000 cells, or a little above the peak seen) that were not
       measured for every run. Routing up to M6
       made the cache's tag store harder to route: it peaked at 13.8 GB with
       two threads and took four detailed-route iterations, against 47
       minutes in all before, when it could use M7.
   * - The pooling and dequantizing units are laid out at two lanes
     - Runs ``pool`` and ``deq`` lay out ``fsh_pool`` and ``fsh_deq`` at
       LANES 2, which keeps lanes 0 and 32 of every chunk. Both pass (22,047
       and 15,343 cells, +244.2 ps and +933.1 ps at the slow corner). A
       two-lane layout does not carry the load of the signals
       that fan out to all 64 lanes (the common enable, the row scale into every
       lane's operand register and the multiplier operands).
   * - The logic of the reorder buffer, the index unit and the cache themselves is not laid out
     - ``fsh_rob`` is 70,372 cells and 40 macros at one read port and four IDs
       with a row table of 256 entries, and more at the present 512, and
       ``fsh_idx`` 93,043 cells and 36 macros at any build, because their
       table sizes are package constants, so their submodules are laid out
       one by one. The parent runs ``rob``, ``idx`` and ``hot`` lay out the
       logic of the parents with their children as macros. ``rob`` holds
       62,685 cells of its own, ``idx`` 2,863 and ``hot`` 7,772 with the
       data store's own logic. Only ``hot`` has been run, and it did not
       pass global route (``make pnr`` fails). The parent flow passed only
       on ``fp32_mul_h``, which has no flop, so the clock tree of a parent
       with flops beside child macros has not been seen after routing.
   * - The scratchpad is laid out at 32 of its 64 lanes
     - Run ``spad`` lays out ``fsh_spad`` at ARRAY_N 2, D_MAX 256, F_MAX 64
       and LANES 32, which keeps the first 16 elements of every 32-element
       bank word (27,979 cells and 8 macros, +462.8 ps at the slow corner).
       The unit test runs the same build. With the former
       ``fakeram7_256x32`` tiling of the banks, a run at LANES 16 (14,779
       cells, 20 macros) passed as well, and three runs at the full 64 lanes
       (up to 50,352 cells after synthesis and 72 macros) were stopped in
       detailed route. The out-of-memory killer stopped the first at
       20.7 GB, and the first iterations of the other two took 51 and 61 minutes,
       peaked at 22.4 and 22.8 GB on a 24 GB machine and left 12,597 and
       14,303 violations. A reduced layout does not carry the load and wire
       length of the full-width read and write buses, which synthesis times
       at full size (+342.5 ps, ``make synth-fsh_spad``). Smaller D_MAX and
       F_MAX alone would put the RAMs under 4,096 bits, so they become flops.
       No run has been made at 64 lanes with the ``fakeram7_256x256``
       columns, which give 16 macros there.
   * - The netlist checks cover two runs
     - ``make gate`` (reset from X and the first top-level job) passes on the
       ``fsh_rob_bagq`` and ``fsh_ow`` layouts. ``make gate-top`` fails to
       build for ``cmd``, ``flat``, ``idx_off`` and ``idx_walk`` on their
       earlier layouts, because a netlist has no module parameters for
       ``fsh_top`` to set (``cmd``, ``flat``), flattens unpacked array ports
       (``idx_off``) and lacks the internal nets that the index unit's
       checker reads (``idx_walk``). It was not tried on their present
       layouts.
   * - Zero-delay netlist simulation
     - ``make gate-top`` runs without SDF and with two-state sequential cell
       models, so it checks function, not timing or X propagation. X is checked
       only by ``make gate-reset``.
   * - The fast corner misses some arcs of the slow corner's cells
     - OpenSTA warns (STA-1111) that the fast-corner XOR, XNOR and half-adder
       cells have timing arcs that the slow-corner libraries lack. STA keeps the
       arcs of the first library read, so those arcs of the fast corner are not
       timed.
   * - The RAM macros have one library for both corners
     - The fakeram and fakeregfile libraries are read at both corners, so the
       macro timing does not change from WC to BC.
   * - ``make pnr-check`` does not judge slew, capacitance, fanout or antenna
       reports
     - It fails on unrouted nets, router DRC, negative setup or hold slack,
       a missing or unparsed report and a module without a run, but not on
       the slew, capacitance, fanout or antenna figures.
   * - Each port is timed against the clock pin of one flop
     - Under ``FSH_LAYOUT`` the port delays refer to the clock pin of the first
       flop that STA lists, which stands for the far flop in ``fsh_top``. A
       unit's real neighbour may sit on a leaf of the clock tree with a
       different insertion delay.
   * - Two coverage exclusions rest on reasoning
     - ``fsh_cmd_fetch.sv`` line 485 and ``fsh_rob_bagq.sv`` lines 110 to
       111 are excluded as unreachable by argument, not by proof.
   * - ``test-rob_gather`` repeats a testbench build
     - It builds the same tb_rob as the two-port configuration of
       ``test-rob``.
   * - The release-order proof covers two features a sample
     - ``make formal`` proves the release order by induction with the
       issuer, both read ports and the reorder buffer, but the harness
       numbers two bags a sample, bags have at most three one-piece rows
       and the tables are reduced. F up to 6 is checked for the release
       order only by simulation.
   * - The release-order proof is the longest formal job
     - Its 24 induction tasks took 2,245 s of wall time in the two-core CI
       run of the present RTL (``make formal``, one task at a time), longer
       than the other proofs together. The formal stage ended at 2,935 s and
       the whole run at 3,634 s, inside the two hours that CI allows. Other
       solvers, smtbmc options and a further simplified model gave no saving
       beyond the spread between runs, so the proof is unchanged.
   * - Each formal property is written twice
     - The bookkeeping of every formal checker is kept once, and each
       property stands in it as an immediate assertion for SymbiYosys and as
       a concurrent assertion with the same label for Verilator. The two
       expressions are still typed separately, and ``make formal`` checks
       only that both forms of every label exist.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The end stamp of a job without writes is checked against its bounds
     - The specification gives only a range for it.
   * - ``make test-grad`` bounds ``GRAD_STALLS`` and ``GRAD_HOLDS`` only
     - The model has no timing. The test requires no stalls without a
       merge, no holds without a row in two groups, and a hold in the
       ``hold`` case.
   * - ``make test-grad`` writes ``GRAD_INJECT`` only while the unit is idle
     - A flip is armed after 64 idle cycles, so that the model knows the
       word it lands in. An arm in the cycle of an accumulator write, or
       with additions in flight, is not tested.
   * - Top-level ECC injection is aimed by memory timing
     - The case ``ecc_inject`` holds back every other bag's rows for 2,000
       cycles so that the aimed vector is written first. The specification
       gives no upper bound on when a ready chunk is written.
   * - Random jobs of ``make test-top`` leave some features to directed cases
     - ``make regress`` draws ring wrap, ``STOP``, a full completion queue,
       stray responses and ECC flips into its random cases, but the three
       seeds of ``test-top`` do not. Held write responses are tested only by
       directed cases.
   * - Two ID counts are tested in the suite
     - The default and small builds have 64 IDs a port and the mid build 16.
       The small build at 4, 8 and 16 IDs and the default build at 4 were
       run once outside the suite (``make regress`` with the build
       parameters overridden, seeds 1 to 60 and 1 to 12), and every job was
       bit-exact.
   * - Some random scenarios are kept apart
     - Seeds that reset in mid-traffic carry no ``STOP`` or full-queue
       check, because the testbench expects the reset to cut one of them
       off. ECC flips on table vectors use sum mode and features 1 to 3.
   * - Stray responses in traffic are placed by the testbench
     - Each stray R beat or B response waits 1 to 400 cycles with a burst or
       write open. Once every descriptor has been read, an owed R beat goes
       ahead of the last beat of a port's only open burst, and once every
       output beat has been written, an owed B response goes out at once,
       so the count asked for is always sent, but in a case with little
       traffic the strays come close together. Stray R beats use only row
       IDs below ``IDS_PER_PORT`` and, on port 0, control IDs.
   * - No top-level case for INT8 rows at D = 16 completing on both ports in
       one cycle
     - The reorder buffer test covers it (237 such cycles).
   * - The carry into ``CYCLE_HI`` is tested by forcing the low counter
     - A real carry takes 2^32 cycles.
   * - The counter clear sweep takes two of its totals from its own runs
     - ``GRAD_STALLS`` and ``GRAD_HOLDS`` depend on timing and the model
       gives no total for them, so the cases ``counter_clear`` and
       ``counter_clear_ue`` compare their final counts with the counts at
       the end of the traced runs. For these two the sweep checks that a
       clear and an increment in the next cycle are both kept, not the
       total itself.
   * - The clear assertions of the register file trust its own write decode
     - ``a_ecc_clear_write``, ``a_hot_clear_write`` and
       ``a_grad_clear_write`` in ``fsh_cmd_regs_chk`` compare each clear
       with the accepted write as the register file's ``wr_fire`` and
       ``wr_addr`` give it. They check the address and the cycle of each
       clear, not the acceptance of the write on the AXI4-Lite port, which
       the unit and top-level tests check.
   * - A stray response in the cycle that opens a burst on its ID is not
       specified
     - The port checkers count the new burst before the response, so such a
       response would be counted. The testbench never sends one, because it
       holds ``AWREADY`` and ``ARREADY`` low while it sends a stray
       response.
   * - A top-level run with a raised error limit can pass after a failed
       assertion
     - ``tb_top`` prints its PASS line from its own checks, and
       ``dv/top/test.mk`` scores a run by that line and the exit code. At
       Verilator's default error limit the first failed assertion stops the
       run, so a run in the suite cannot pass after one. A run started by
       hand with ``+verilator+error+limit`` raised can print PASS and exit
       with 0 after failed assertions (for example ``stray_b_then_gather``
       with the port checkers of before the drop rule).
   * - The counter clear sweep does not run on the mid build
     - ``counter_clear``, ``counter_clear_ue`` and ``counter_clear_parity``
       run on the default and small builds, and no random case aims a
       clearing write at a counter that steps.
   * - The mid-traffic reset never lands while the engine is held
     - ``+reset_mid`` fires on an output write, so it cuts off the STOP and
       full-queue checks only while the engine waits for IDLE or the queue
       fills, never while the engine is stopped or the queue is full.
   * - A top-level testbench build is judged current by file times
     - ``dv/top/test.mk`` rebuilds ``tb_top`` only when a source is newer
       than the last build's result, so a source edited while a build runs
       is not rebuilt. A clean checkout, as in CI, is not affected.
   * - The two-lane build of the pooling testbench runs one seed
     - It sees only lanes 0 and 32 of every chunk. The lanes between are
       tested only at the default width.
   * - The unit tests of the array and the flatten unit split K by the
       design's own depth
     - ``tb_ia`` and ``tb_flat`` check the latency with the specification's
       K but place the boundary between the two units at the design's
       ``FLAT_WR_DELAY``. A stage that moves from one unit to the other is
       caught only by the top-level monitor. With a netlist of the flatten
       unit in ``make gate-top``, the top-level monitor also takes the
       buffer write from ``FLAT_WR_DELAY``.
   * - The dequantizer test runs one seed pair and leaves meaningless lanes
       unchecked
     - ``test-deq`` uses generator seed 7 and simulator seed 11. Lanes at or
       above D and the absent half of an FP32 piece carry no meaning and are
       not compared. It writes about 280 MB of vectors while it runs.
   * - The first-error rule is not measured by line coverage
     - It is one function in ``fsh_pkg``, and Verilator puts no coverage
       points in package functions. The tests reach it (``test-ia`` reports
       samples with an ECC error behind a pooling error).
   * - Three design-review cases are reached only by the reorder buffer
       test
     - A mean bag waiting behind a weighted one (and the reverse), a bag
       waiting for accumulators across a change of D, and a BF16 piece at
       D = 80 that reads three beats are hit by ``test-rob`` alone. The
       top-level cases ``mean_then_weighted``, ``d256_then_d64``,
       ``d64_then_d256`` and ``bf16_d80_unaligned`` run the same mixes
       without reaching the wait or the three-beat read.
   * - The row-request rate gate is 0.99
     - ``test-idx`` passes its rate suite at 0.99 rows a cycle, which would
       let about 390 idle cycles through in that run. The run measures
       0.9998, and its 6 idle cycles fall at the change between its two
       jobs.
   * - Long bags and some resets are not simulated
     - Bags of more than about 5,000 lookups are not run, although the
       counters are sized for 2^32 - 1. The command processor test does not
       reset the unit in the middle of an AXI4-Lite transfer or check the
       exact cycle at which a ``CQ_POP`` write and a job end meet.
   * - The 2 by 2 array has no top-level build
     - ``ARRAY_N`` 2 is run by ``test-ia``, ``test-spad`` and the formal
       proofs only.
   * - The gather measurements read the issuer's entry credit
     - The row-table occupancy comes from ``entry_credit_q`` inside
       ``fsh_issue`` by a hierarchical reference, so a ``tb_top`` with a
       netlist of the issuer does not build, and a credit that drifts from
       the table it counts is not seen by the measurement. L is taken at the
       read port, a few cycles before the row's arrival in the reorder
       buffer.
   * - The row-burst assertion cannot catch a wrong row size
     - ``a_row_burst_beats`` checks every row burst against the beats that
       the reorder buffer was given for its row, but both take the count
       from the same row request. A wrong size in the package functions is
       caught by the index fetch test and by the top-level cases that
       place an FP8 row's end at a 4 KB boundary with DECERR above it.
   * - The reorder buffer proof has no FP8 rows
     - The formal harness of the reorder buffer maps format codes above 4
       to FP32, so the release-order proof covers the five formats of
       release 1.0 only. FP8 rows are covered by simulation.
   * - The onnxruntime cross-check leaves out jobs with values that are not
       finite
     - The model's own results are compared for every job, but most random
       jobs with FP8 tables of all 256 codes hold a NaN or an infinity and
       are not cross-checked. FP8 tables of finite codes and the model's
       seven-format jobs are.

   * - The ci share of the directed cases leaves out 24 small-build runs
     - The runs left out were picked from the coverage files of one
       full-size run, as runs that add no coverage point. Nothing in CI
       checks that this still holds when cases or RTL change, and equal
       coverage does not give equal checking: the 24 cases are not scored
       bit-exact on the small build in CI. ``make test-full`` and
       ``make regress`` run them.
   * - The CI stage table counts no solver that sby stops at its time limit
     - sby kills a solver at its limit without waiting for it, so the CPU
       time of a timed-out proof is not in the formal stage's figure. A
       stage that passes is counted in full.

Mutants
=======

Five rows of ``dv/mutants/table.tsv`` survive their test and are listed in
``dv/mutants/survivors.tsv``:

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Row
     - State
     - Reason
   * - m24
     - equivalent
     - Proved by ``make mutants-equiv`` for the parameters of every tested
       build.
   * - m28
     - equivalent
     - Proved by ``make mutants-equiv``. The proof compares the free slot
       only in cycles of its free pulse, when the flatten unit reads it.
   * - m38
     - equivalent
     - Proved by ``make mutants-equiv`` for the parameters of every tested
       build. The free tag is read only in cycles with a free tag.
   * - m9
     - waived
     - The order of the first tie after reset on port 0 is free in the
       specification.
   * - m15
     - waived
     - Lanes outside a piece never reach an output.

A row's test starts at the build or seed that the table's start column
names, through make variables of its test group (``CMD_SEEDS``,
``POOL_SEEDS``, ``SPAD_SEEDS``, ``IA_BUILDS``, ``OW_SEEDS``). If a group
renames such a variable, make ignores it and the row runs its whole group,
which is slower but still decides the row. A crash of the simulator that
makes a test group print its failing line counts as a kill. In one loaded
six-core CI run, the make of two rows stopped with ``wait: No child
processes`` right after its first build and the old script counted both as
kills. The cause was not found. A row now needs a failing check of a run to
be killed, and ``dv/mutants/run.sh`` runs a row's test once more when its
make lost its child processes, so a second loss fails the stage.

Performance and design weaknesses
=================================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The 1R1W RAM wrapper delays every write into its macros by one cycle
     - About 6,500 flops of the default build hold the delayed write so
       that a read of the word being written returns the old data, as the
       flop model does. The macro's behaviour when both ports meet is not
       specified.
   * - The mid build's scratchpad RAMs map poorly
     - Its 144 by 80 arrays map to five ``fakeram7_256x32`` macros each and
       leave 72% of the bits unused.
   * - INT64 indices with short bags over many tables give about 0.6 row
       requests a cycle
     - Almost every bag needs a new index beat, and 16 index tags allow
       about 16 beats per read latency. Per-table read-ahead would fix it.
   * - Rows of one piece (FP32 up to D = 32, other formats up to D = 64)
       release at about 0.64 rows a cycle with 200 cycles of latency
     - The rate is bounded by 64 read IDs a port, not by the release
       window.
   * - FP8 rows gather at half the byte rate of BF16 rows
     - The pooling unit takes one 64-element piece a cycle, so FP8 E4M3 rows
       at D = 256 reach 49.8% of 128 bytes a cycle under the gather
       target's conditions (``make measure-gather``). The element rate is
       that of BF16 rows. The gather target is stated for BF16 rows only.
   * - BF16 output rows leave at one beat every two cycles
     - A BF16 beat needs two lines of the single-port output buffer, so the
       writer reads every other cycle. The element rate equals that of FP32
       rows. No target covers the write rate.
   * - The interaction array clocks every cycle
     - When idle it is fed zero operands, so idle cycles still cost dynamic
       power. No clock gating is built.
   * - Nothing in the issuer limits outstanding bursts per control ID
     - The reorder buffer counts up to seven per ID. The requesters stay
       below that (a table array needs at most five), and a checker
       assertion fires above it.
   * - A stale response on an ID with a transaction outstanding is taken as
       that transaction's
     - The engine drops a response only when its ID has nothing
       outstanding. Every write burst uses one ID, so a B response left from
       before a reset would complete the oldest burst of the next job. The
       specification therefore requires the AXI subsystem to be reset with
       the engine.

Pinned hot-row cache
====================

The cache meets its gather target, is synthesized at 400 MHz and passes
its tests, proofs and mutant rows in CI. The items below are what its
closure still lacks.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The cache's data banks drive their macro pins without falling-edge
       copies
     - The reorder buffer's read select settles too late for half a period,
       so the data banks take their enables and address straight to the
       macro pins (``DIRECT_SELECT``). Hold at those pins must come from
       buffers in layout, unlike every other RAM. The bank run ``hot_bank``
       meets hold at both corners (29.8 ps at the fast one) from its input
       ports with the 50 ps hold budget of every port, but the path from the
       reorder buffer through the cache's parent run has not been laid out.
   * - The cache's data store is laid out only as its banks
     - The data store missed in every run of the whole store. With the 16
       macros of the 256-bit tiling, its runs were stopped by the
       out-of-memory killer at 21.5 and 20.5 GB or stopped near 20 GB in the
       first detailed-route iteration, and its last run (60% utilization,
       3 µm halos, two routing threads) left 11,671 violations after a first
       iteration of 66 minutes at a 19.4 GB peak. One bank
       (``fsh_hot_bank``, four macros and eight SECDED decoders) is now laid
       out alone and passes (``hot_bank`` in the README's layout table,
       5.6 GB peak). The cache's parent run, which has not passed, places
       it four times and lays out the store's encoders, write register and
       error counts. No run that holds cache logic allows ``make gate-top`` (see
       the README).
   * - One-row bags are limited by the bag queue, not the row table
     - The bag queue stays at 256 tokens, so with one-row bags it, not the
       512-entry row table, limits how far the index fetch runs ahead.
   * - The bit-exact share with pin jobs rests on few random pin jobs
     - ``make regress REGRESS_SEEDS=437-444`` on the present RTL drew 26
       random pin and unpin jobs on all three builds, from seeds 438 and 442
       on the default and small builds and 439 on the mid build, against 100
       in the directed cases. ``make regress REGRESS_SEEDS=401-408`` on the
       sources with the cache drew 96 (32 on each build). The mid build's only
       directed cache case is ``hot_ue_wide``, so its pin and unpin jobs come
       mostly from random cases. Random seeds that check ``STOP``, fill the
       completion queue or flip scratchpad bits get no pin jobs.
   * - The gather figure rests on one testbench seed
     - The read port models, the register accesses and the completion
       polls of ``tb_top`` draw from one random stream, so a change of the
       testbench or of the engine's timing gives the run of
       ``make measure-gather`` other read latencies from the same seed.
       When the cache was added, its figure into the pooling unit went from
       0.991 to 0.984, within the spread over seeds that the test plan gives
       (Verification, section Top level), and its run from 10,047 to
       10,228 cycles, while the job itself took 12 cycles less. The longer
       run lies in the testbench, which now reads ``BUILD2`` and the seven
       ``HOT_*`` registers before its first doorbell and the counters again
       after the job, and whose completion poll comes at another random
       cycle. CI measures one seed only.

Backward scatter-add
====================

Backward jobs are built, wired on every build and pass their unit and
top-level tests in CI. The feature's closure has not been done, so the
items below stand.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The throughput target of the backward job is not measured
     - No measurement run exists yet for the target at D = 128 with 32
       lookups a bag, half of them to 16 hot rows. The flush issues its row
       reads in entry order, so a read held for a pending write response
       also holds every later read of its group, and with hot rows in
       consecutive groups this may cost throughput.
   * - Most of the gradient unit is not laid out
     - ``fsh_grad`` meets setup after synthesis (+831.7 ps,
       ``make synth-fsh_grad``), but only ``grad_issue``, ``grad_lookup``
       and the multipliers and accumulator at four lanes (``grad_coef``,
       ``grad_acc``) have passing layouts. The paths that were suspected
       to be long at 400 MHz (the tag RAM output through the 42-bit way
       compare, the encoder and injection into the accumulator write, the
       landing RAM output into the flush adders and the compare against
       the 128 slots of the write-address table) have at least 832.6 ps of
       slack before placement, so wires and clock skew are what layout
       must show. The multipliers and the accumulator hold 15,001 and
       136,913 cells besides their FP32 parts at 64 lanes, so their runs
       keep 4 lanes (``LANES 4``), which does not carry the load of the
       signals that fan out to every lane. The flush row sum's 16 adders
       are the width of a beat, so its run is a parent of 16 ``fp32_add``
       blocks. The command processor, the issuer, the output writer, the
       index fetch's stages and the reorder buffer's read port are laid out
       again with the change. The index fetch's table-major walk puts one
       more mux level before the ring-valid select of the gather path.
   * - No formal proof or mutant rows of the gradient unit
     - The group rules, the replay on a close and the address-matched read
       hold are checked by the Murphi pipeline model, by concurrent
       assertions in the gradient unit's checkers in every unit and
       top-level run, and by the tests. No SymbiYosys proof covers them and
       no mutant row is drawn from the unit's lines. The no-live-ID proof
       covers direct reads.
   * - A close re-compares the requests behind it instead of replaying them
     - A request that has already read the closed half's tags is compared
       again against the new half, where only the entries opened since the
       close can be valid and are forwarded, in place of being squashed and
       read again. The outcome is that of the replay in the architecture,
       and it costs no cycle. The pipeline model models a replay.
   * - The cache's write-update lags the output writer by a few cycles
     - A row's beats reach the cache's data store about four cycles after
       the output writer takes them. Only the job barrier keeps a later
       gather from looking the row up before that, because the job
       completes after its last write response, which comes later still.
   * - The output writer relies on the gradient unit for the job end
     - The output writer takes the backward job's status whenever no row
       is partly sent. The gradient unit never offers it beside a row beat,
       which a checker asserts, but the output writer does not enforce it.
   * - A poisoned bag still takes a ``dY`` buffer slot
     - A bag poisoned by its offsets reads no gradient but holds one of the
       eight buffer slots while its rows pass, which can delay the reads of
       the next bags.
   * - The accumulator ECC counts can lag
     - When both halves read 32 codewords with errors in one cycle, the
       count port carries the excess in a saturating carry of 255 over the
       next cycles.
   * - The release model of ``make model`` runs past its limit on two cores
     - ``rob_release`` reaches 2.42 of its 2.93 million states in 300 s with
       two threads on a loaded machine, so ``make model`` fails there. The
       model is unchanged since its recorded pass, which used every core,
       and it was not run again on more threads. The message model and the
       gradient pipeline model pass on two threads (Verification, section
       Murphi models).

Features not yet built
======================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Feature
     - State
   * - Per-feature dimensions with projection
     - Later work of the requirements, not started. Every table's D must
       equal the job's D.
   * - Multi-tenant queues with bandwidth shares
     - Later work of the requirements, not started. The engine has one
       descriptor ring.
