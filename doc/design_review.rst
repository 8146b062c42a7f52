=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below comes with the concrete case
that breaks the plan, the change that was made, and the test or run that
covers it. The last column says whether the tests and runs named passed on
the design as it stands.

.. list-table::
   :header-rows: 1
   :widths: 30 8 27 20 15

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - F = 2, D = 16: a younger sample's dense bag finishes while the oldest
       bag waits for a slow row. It has no scratchpad slot and blocks the
       pooling output, so the oldest bag never completes. At D = 256 one
       younger bag is enough.
     - high
     - Bags enter the release window in bag order and only once their sample
       owns a scratchpad slot. Slots go to samples in order. Accumulators are
       taken on admission.
     - ``starve_d16`` and ``starve_d256`` in ``test-top-directed``, the
       starvation phase of ``test-rob``, and the admission rule in the
       release model (``make model``).
     - passes
   * - BF16, D = 128: a ready handshake from the adders back to the reorder
       buffer puts the whole release pipeline in every bag's recurrence and
       gives about 40% of the gather rate.
     - high
     - The reorder buffer spaces two pieces for the same accumulator lanes
       by the adder depth. Release, dequantizer and pooling form one pipeline
       with a common enable, so spacing at release is spacing at the adders.
     - Spacing assertion ``a_spacing`` in the pooling checker in every
       top-level run, ``test-rob_gather`` (0.969 pieces a cycle), and
       ``make measure-gather`` (0.984 of 128 bytes a cycle into the
       pooling unit, target 0.90).
     - passes
   * - F = 2 after reset: the first tile reads features 2 to 15 that no
       sample wrote and reports ECC errors from random contents.
     - medium
     - Features at or above F are neither read nor checked and give zero
       operands.
     - ``ecc_clean`` in ``test-top-directed`` and the F = 2 and F = 17 runs
       and injection tests of ``test-spad``.
     - passes
   * - F = 17, N = 16: the last diagonal tile holds only feature 16, so the
       last write comes a tile earlier and the latency formula breaks.
     - medium
     - Only tiles holding a pair are visited. T(F) is one less when
       F mod N = 1, and the formula uses (F - 2) mod N for the last row.
     - ``test-ia`` at every F for N = 16, 8 and 2, ``f_not_multiple_n16`` and
       ``f_not_multiple_n8`` in ``test-top-directed``.
     - passes
   * - The engine alone is reset with bursts outstanding. Stale beats fill a
       reused ID and stale B responses complete the next job early.
     - medium
     - The engine reset also resets the AXI subsystem on its ports. A stray
       response is dropped and sets ``PROTO_ERR``. ``STOP`` and ``IDLE`` let
       software quiesce first.
     - ``reset_mid_traffic`` in ``test-top-directed`` and seed 2 of
       ``test-top``, both with a register access in the first cycle after
       reset. ``reset_mid_traffic`` also injects stray R and B responses.
     - passes
   * - A rejected job completes while the job before it still waits for 32
       write responses, and samples of two jobs pass each other at the start
       gate.
     - medium
     - Job ends travel through the write-response queue in order with the
       bursts. Samples start in order.
     - ``desc_err_behind_held_b``, ``d256_then_d64`` and ``d64_then_d256`` in
       ``test-top-directed``.
     - passes
   * - Back-to-back jobs at F = 64, D = 128, B = 1 wait for the table load and
       two dependent reads each, about 15% slower.
     - low
     - The index fetch table RAM has two halves.
     - ``back_to_back_tables`` in ``test-top-directed`` and the rate run of
       ``test-idx``.
     - passes
   * - INT8 rows at D = 16 complete on both ports in one cycle while the
       issuer allocates and release reads. A single row-table RAM has too few
       write ports.
     - low
     - The row table is split by writer.
     - Directed phase of ``test-rob`` (237 cycles with both ports
       completing).
     - passes
   * - Four jobs start while the completion queue has one free entry.
     - low
     - A job starts only when an entry is free after counting the jobs in
       flight.
     - ``test-cmd`` and ``cq_full`` in ``test-top-directed``.
     - passes
   * - A decreasing offset pair gave a bag that was both empty (+0.0) and
       poisoned (NaN).
     - low
     - The bag is poisoned (NaN) and has no rows.
     - ``test-idx`` and ``empty_bag_mean`` in ``test-top-directed``.
     - passes
   * - F = 2, D = 64: sample 1 finishes pooling while sample 0 still has 99
       rows to go. Its completing write is held at the start gate and stalls
       the release pipeline that sample 0 needs, so the engine hangs. D = 128
       hangs the same way.
     - high
     - The piece that completes a sample is released only after every vector
       of the earlier samples has been written, so the held write can never
       block rows that an earlier sample needs.
     - ``long_bag_first_d64`` and ``long_bag_first_d128`` in
       ``test-top-directed``, the completion hold in ``test-rob`` and the
       release model.
     - passes
   * - A mean job's last bag and a weighted job's first bags are open
       together and need the shared multiplier in the same cycle.
     - high
     - A mean bag is not admitted while a weighted bag is open, and the
       reverse. The pooling checker asserts that the multiplier is never
       wanted twice.
     - The window phases of ``test-rob``, which make a mean bag wait behind
       a weighted one and the reverse (cover points
       ``c_win_wait_mean_behind_wsum`` and ``c_win_wait_wsum_behind_mean``),
       ``mean_then_weighted`` in ``test-top-directed``, assertion
       ``a_mul_shared`` in the pooling checker and ``a_mult_drain`` in the
       reorder buffer checker. The top-level case runs the mix but does not
       reach the wait.
     - passes
   * - D changes between jobs. A window limit taken from one job's D lets
       bags of the other job take accumulators that are still in use.
     - high
     - The window limit is the count of free accumulators. A bag is admitted
       only when the C accumulators it needs are free.
     - The window phases of ``test-rob``, which make a bag wait for
       accumulators across a change of D (cover point
       ``c_win_wait_acc_d_change``), and ``d256_then_d64`` and
       ``d64_then_d256`` in ``test-top-directed``, which run the change but
       do not reach the wait.
     - passes
   * - An offset beat returns DECERR with zero data. A bag bounded by it runs
       from 0 to 400,000, or beyond 2^60 with INT64 offsets, and the job
       never ends.
     - high
     - A bag that uses an offset from a failed read is poisoned and has no
       rows.
     - ``test-idx`` and ``offset_decerr`` in ``test-top-directed``.
     - passes
   * - BF16, D = 80: a 64-element piece of an unaligned row spans three
       beats. With two banks, beats 0 and 2 share a bank, so interleaved
       release delivers the piece a cycle late and breaks the spacing.
     - high
     - Each port's data store has four banks by beat address, and a row uses
       consecutive beat addresses, so three beats are read in one cycle.
     - ``test-pool`` (every granule), ``test-rob`` (cover point
       ``c_win_three_beats_bf16_d80``), and ``bf16_d80_unaligned`` in
       ``test-top-directed``, which does not reach the three-beat read.
     - passes
   * - A row error in sample 0 arrives after an index range error in
       sample 1 was found, so "first error" would depend on memory timing.
     - medium
     - The first error is that of the lowest sample, then the lowest
       feature, then the lowest code. ``WR_ERR`` is first only when no other
       error occurred.
     - ``first_error_order`` in ``test-top-directed``.
     - passes

FP8 tables
==========

The plan for the FP8 tables was reviewed by one reviewer, who worked
concrete cases through it. The last column says whether the tests and runs
named passed on the design with FP8 tables.

.. list-table::
   :header-rows: 1
   :widths: 30 8 27 20 15

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - FP8 rows are sized as INT8 rows. An FP8 row at D = 128 and index 31
       of a table at 0x10000 ends exactly at 0x11000. Sized as 136 bytes it
       crosses the 4 KB boundary and is split, and its second burst reads a
       beat that the memory answers with DECERR, so a valid index poisons
       its bag. If the issuer sizes the row by D bytes while the reorder
       buffer expects the INT8 beat count (one beat against two at D = 64),
       the row never completes and the job hangs.
     - high
     - An FP8 row is D bytes with a pitch of D, and at byte offset o in its
       beat it spans ceil((o + D) / 64) beats. One package function gives
       the row size of every format, and the index fetch computes each
       row's beats with it. The issuer and the reorder buffer take the beat
       count from the row request.
     - ``fp8_4k_rows`` in ``test-top-directed``, which reads the last rows
       of tables that end exactly at a 4 KB boundary with DECERR on the
       page above, among them index 63 at D = 64 from 0x20000 and index 31
       at D = 128 from 0x10000. The ``fp8`` suite of ``test-idx``, the FP8
       samples of the split phase of ``test-rob``, and the assertion
       ``a_row_burst_beats`` of the issuer checker in every top-level test.
       Both sides of that assertion take the beat count from the same row
       request, so it checks the issuer against the reorder buffer, not
       the row size function.
     - passes, with the assertion in every run of ``make coverage``
   * - The model gives a negative NaN. ml_dtypes widens E4M3 0xFF and E5M2
       0xFD, 0xFE and 0xFF to 0xFFC00000, and x86 gives the same negative
       NaN for inf - inf and 0 x inf, while the hardware gives the canonical
       0x7FC00000. A random FP8 row of D = 128 holds a NaN with a
       probability of 0.63 (E4M3) to 0.95 (E5M2), so nearly every FP8 job
       would miss bit for bit.
     - high
     - The model replaces every NaN by the canonical NaN after each
       conversion and each arithmetic step.
     - ``fp8_nan_review`` in ``test-top-directed`` (E4M3 0xFF, E5M2 0xFD,
       E5M2 +inf and -inf summed in one element, and zero weights on
       infinite elements, compared bit for bit), the FP8 NaN and infinity
       checks of ``test-model``, and the FP8 NaN corner bags of
       ``test-pool``.
     - passes

Pinned hot-row cache
====================

The plan for the pinned hot-row cache was reviewed by one reviewer, who
worked concrete cases through it. Each covering case runs in
``test-top-directed`` on the default and small builds against the reference
model, which predicts every output byte, completion entry, cache register
and row burst. The last column says what those runs gave on the design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 27 20 15

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - A BF16 row at D = 16 is pinned right after reset. It fills one beat,
       the next row starts at beat 2, and beat 1 is never written. A hit
       reads both beats of the pair and checks beat 1's power-up contents,
       which fail most of the time, so a good row poisons its bag with
       ``ECC_UE``. A double error in bytes of a neighbouring row in a shared
       beat poisons a good row in the same way.
     - high
     - The fill writes encoded zeros into the beats a row occupies past its
       last beat, and a hit checks only the codewords that hold the row's
       elements. Tag parity counts only valid ways.
     - ``hot_odd_beats`` (rows of one and three beats pinned right after
       reset and hit, with no ECC count allowed) and ``hot_neighbour_ue``
       (double flips into codewords of neighbouring rows, padding and an
       INT8 scale and bias in the row's own beat, then one into the row's
       own codeword that must poison).
     - passes on both builds
   * - A pin list names row A twice. If the second entry is checked against
       valid ways only, it takes a second way and a lookup of A matches two
       ways. If it matches the way being filled and counts as pinned, an
       SLVERR on the first copy leaves A unpinned while the completion says
       it is pinned.
     - high
     - An entry that matches a valid way or a way being filled is a
       duplicate. It changes nothing and counts as neither pinned nor
       failed. A lookup matches at most one way, which a checker asserts.
     - ``hot_dup`` (a row twice adjacent, a row twice far apart, and a row
       whose first copy fails with SLVERR named again), with the completion,
       the hits and the row bursts of the next gather checked.
     - passes on both builds
   * - Gather, pin, gather in one ring. The pin descriptor is fetched while
       the first gather drains, so the kind is known only after the fetch.
       If the pin job waits for zero jobs in flight while counting itself,
       it waits forever, and the old path would load its list as a table
       array and send a job token.
     - medium
     - Every descriptor is fetched and checked as before. A pin or unpin job
       loads nothing and sends no token, starts once every earlier
       completion is written, and no later descriptor is fetched until its
       own completion is written. Its start stamp is its descriptor read.
     - ``hot_ring`` (gather with slow rows, pin, gather, unpin list,
       gather, unpin all, gather in one doorbell) and ``hot_stop`` (STOP
       with a pin job rung behind a gather).
     - passes on both builds
   * - An INT8 row at D = 64 at byte 4048 of a page takes two one-beat
       reads, the second holding scale and bias. The first returns SLVERR
       and the way is freed, a later entry of the same set takes it and
       completes first, and the failed row's late second beat writes its
       scale and bias over the new entry's.
     - high
     - A way stays taken until every read of its row has returned its last
       beat. A failed entry's way stays taken until the job completes.
     - ``hot_4k_fail`` (that row with SLVERR on its first burst and its
       second burst held back 2,000 cycles, a later entry of the same set,
       gathers of the later row in sum and weighted-sum mode, and a second
       pin job that reuses the freed way).
     - passes on both builds
   * - An upset in a pinned INT8 row's bias makes every later bag that uses
       the row wrong with no error, and no test can reach the tag parity
       check because the injection flips only data codewords.
     - medium
     - Scale and bias are kept as one (72,64) SECDED codeword with the data
       store's rules, and ``HOT_INJECT`` can flip a data codeword, a scale
       and bias codeword or a tag entry.
     - ``hot_inject`` (one and two bits into each of the three, bits beyond
       the item's width and the reserved target), with the cache counters,
       the ``ECC_UE`` poison and the parity misses read from memory.
     - passes on both builds

Backward scatter-add
====================

The plan for the backward scatter-add was reviewed by one reviewer, who had
only the requirements and the plan. Each covering case runs in
``test-top-grad`` against the reference model, which predicts every row
write in order, the final memory image, the completion entry and the
counters, and the testbench checks that no read of a row starts before the
write response of its earlier write. The last column says what those runs
gave on the design.

.. list-table::
   :header-rows: 1
   :widths: 30 8 27 20 15

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - D = 128, groups of about 64 rows. Waiting for every write response
       of group k before the first row read of group k + 1 leaves the write
       port idle for the read latency plus the write response latency after
       every group, about 1.4 to 1.8 times the beats written against the
       1.1 target.
     - missed target
     - The next group's row reads start at once. Only a read whose row
       address matches a write still waiting for its write response is
       held, by an address compare against the writes in flight.
     - ``grad_read_hold`` and ``grad_read_hold_mid`` (rows in consecutive
       groups, write responses held 400 cycles, reads returned at once),
       the read hold in the pipeline model (``make model``), and the
       throughput run of the closure, which is not yet measured.
     - ordering passes on the three builds, throughput not measured
   * - Two bits flipped in a new entry's word are found when the next
       contribution reads it, but the sum is written back with fresh check
       bits, so the flush decodes a clean word and writes a wrong row with
       no error.
     - wrong result
     - An uncorrectable error in the read-add-write loop sets a poison flag
       of the entry. A poisoned entry's row is not written and reports
       ``ECC_UE``.
     - ``grad_inject`` (two bits into a word hit again before the flush,
       and into one that is not).
     - passes on the default and small builds
   * - Request i closes the group because its set is full, and request
       i + 1, a hit on row X of the closing group, has already read the
       closed half's tags. It adds into the closed group, so X gets
       fp32(G + fp32(a + c)) where the rule gives fp32(fp32(G + a) + c).
     - wrong result
     - On a close, the requests past the tag read are squashed and replayed
       against the new half.
     - ``grad_close_hit`` and ``grad_close_hit_mid`` (a close by a full set
       followed by a hit on the closing group at every distance up to five
       lookups), and the close and replay in the pipeline model.
     - passes on the three builds
   * - D not a multiple of 64. A new entry that writes only its elements
       below D leaves the codewords above D unwritten, and after reset they
       decode as uncorrectable and drop the row with ``ECC_UE``.
     - wrong result
     - A new entry writes whole words, with encoded zeros above D.
     - ``grad_every_d`` (every D from 16 to ``D_MAX`` from random initial
       RAM state, with the accumulator ECC counters required to stay zero).
     - passes on the three builds
   * - Unpinning every pinned row that a backward job writes frees its way
       but not its beats, which only unpin-all returns, so a table kept
       pinned through training fills the cache after one step.
     - minor
     - Write-update: the flush also writes the new row into the pinned
       entry's beats with fresh check bits, and the entry stays pinned.
     - ``grad_pinned`` and ``grad_pinned_small`` (rows pinned until the
       cache is full, three backward steps, each followed by a gather that
       hits them with no row burst and reads the new values).
     - passes on the default and small builds
