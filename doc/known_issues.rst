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
   * - ``fsh_pool`` and the linked top miss setup before placement
       (-1758.8 ps and -5963.7 ps, ``make synth-fsh_pool`` and
       ``make synth-fsh_top SYN_RELINK=1``)
     - Every failing endpoint lies behind one of two nets that reach the
       arithmetic part netlists unbuffered: the common enable
       ``pool_pipe_en`` (1,549 pins, now a flop output) and the weight
       select in front of the 64 pooling multipliers (576 pins). With a
       300 ps buffer tree assumed on the enable, its paths meet by
       611.2 ps. The weight select stays at -1531 ps, and a buffer tree
       would bring the path to about 1.66 ns. Registering the select would
       add a stage to every weighted and mean term. No placed figure
       exists for either net.
   * - Post-synthesis timing leaves out wires, clock skew, hold, the fast
       corner and the reset
     - Timing is taken before placement with an ideal clock and
       unbuffered high-fanout nets. Setup from ``rst_n`` and from the reset
       synchronizer and recovery on every asynchronous pin are cut. The
       reset also feeds data logic in ``fsh_cmd`` and ``fsh_ow`` with a
       fanout of about 4,300, which must be timed after placement. The
       fakeram libraries have one corner.
   * - ``fsh_deq`` and ``fsh_ia`` are timed from part netlists
     - Their FP32 multipliers, adders and PEs are synthesized alone and
       linked, so no logic is optimized or buffered across a part boundary
       (``scale_s1`` in ``fsh_deq`` drives 577 loads).
   * - ``fsh_deq`` has 492,000 cells
     - Each of its 64 lanes has a full FP32 multiplier for the INT8 and
       INT4 scale, although the quantized value has at most eight
       significant bits. Area only, timing passes.
   * - ``make pnr`` is not complete
     - Layout runs unit by unit at reduced sizes. No run has passed all of
       its checks yet, and the pooling unit and dequantizer take no size
       parameter, so only their arithmetic parts are planned for layout.
       The netlist checks (``dv/gate/``) ran only for ``fsh_ow``.
   * - Coverage counts only the small build's top-level runs
     - The default and mid top-level runs, ``measure-gather`` and
       ``test-top-macros`` run on plain builds, because coverage builds of
       the default and mid tb_top took more than 5,700 s and 2,100 s of
       CPU and were stopped.
   * - Two coverage exclusions rest on reasoning
     - ``fsh_cmd_fetch.sv`` line 484 and ``fsh_rob_bagq.sv`` lines 109 to
       110 are excluded as unreachable by argument, not by proof.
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
     - Its 24 induction tasks take about 23 minutes of CPU (``make formal``,
       two tasks at a time), more than the other proofs together.
   * - The CI run on two cores is estimated, not measured
     - The CPU time of the stages that were measured adds up to about 180
       minutes, about 90 minutes on two cores. ``.ci/run`` prints the
       measured figure at its end.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The end stamp of a job without writes is checked against its bounds
     - The specification gives only a range for it.
   * - Top-level ECC injection is aimed by memory timing
     - The case ``ecc_inject`` holds back every other bag's rows for 2,000
       cycles so that the aimed vector is written first. The specification
       gives no upper bound on when a ready chunk is written.
   * - Random jobs leave some features to directed cases
     - ECC injection, stray responses, ring wrap, ``STOP`` and a full
       completion queue are tested only by directed cases, and every build
       has 64 IDs a port.
   * - No top-level case for INT8 rows at D = 16 completing on both ports in
       one cycle
     - The reorder buffer test covers it (237 such cycles).
   * - The carry into ``CYCLE_HI`` is tested by forcing the low counter
     - A real carry takes 2^32 cycles.

Mutants
=======

``make mutants`` runs the 30 rows of ``dv/mutants/table.tsv``. One row of
the first draw was removed because it does not build
(``dv/mutants/removed.tsv``). Four rows survive their test and are listed in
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
   * - m9
     - waived
     - The order of the first tie after reset on port 0 is free in the
       specification.
   * - m15
     - waived
     - Lanes outside a piece never reach an output.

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
   * - The RAM wrappers have no reset
     - Their write-valid and read-valid flops are not reset. A write of
       random content can land at the first clock edge, in an array whose
       contents are undefined before the first write anyway.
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
   * - ``rob_piece_t`` repeats the fields of the piece control
     - ``fsh_rob`` copies them field by field into the release token
       instead of nesting ``pctl_t``.
