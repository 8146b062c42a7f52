==================
Formal proofs
==================

Eight properties of the engine are checked with SymbiYosys at small sizes: a
2 by 2 interaction array, D of 16, F from 2 to 6, four row-burst IDs a read
port, and a hot-row cache of 4 sets of 2 ways with 16 data-store beats. Each
checker states its properties twice over one set of
records, as immediate assertions that the proofs use and as concurrent SVA
of the same names that only Verilator compiles. The checkers also run in
random Verilator simulations of the proof harnesses.

You run everything with ``make formal``. The proofs run side by side, each
in its own folder under ``build/formal``, followed by three Verilator runs.
The target prints a table with one line per property and fails when a proof
fails, errors, times out or is undecided, when a run fails, or when a
property named in the table has lost its immediate or its concurrent form in
the proof's checker. It needs Yosys with
``read_slang``, SymbiYosys, Bitwuzla and Verilator.

Properties
==========

Every property is proved for every reachable state by 1-induction, with
strengthening invariants in the harnesses and, for the fill engine of the
cache, in its bound checker.

===  =============================  ============  ==========================  ==========  ==========
#    Property                       Harness       Sizes                       Depth       CPU time
===  =============================  ============  ==========================  ==========  ==========
1    Each row is released once, in  fml_rob_top   2 ports, 4 IDs a port, 16   proved      1,040 s
     order within its bag                         entries, up to 3 rows a                 in 24 tasks
                                                  bag
2    No live row-burst ID is        fml_id_top    2 ports, 4 IDs a port       proved      2 s
     reissued
3    Each pair i < j is produced    fml_ia_top,   N = 2, D = 16, F = 2 to 6   proved      51 s, 30 s
     once, at its flattened index   fml_out_top
4    The last output-buffer write   fml_ia_top,   N = 2, D = 16, F = 2 to 6   proved      51 s, 30 s
     lands L(F, D) cycles after     fml_out_top
     the sample start
5    No output slot is written      fml_out_top   N = 2, D = 16, F = 2 to 6   proved      30 s
     between the completion of
     its row and its free
6    A lookup hits only a valid     fml_hot_top   4 sets, 2 ways, 16 beats,   proved      42 s
     entry whose address, format                  D up to 32
     and D equal the request's
7    At most one valid way holds    fml_hot_top   4 sets, 2 ways, 16 beats,   proved      42 s,
     the row of a lookup                          D up to 32                              125 s
8    No data-store write lands in   fml_hot_top   4 sets, 2 ways, 16 beats,   proved      125 s
     a beat of a valid entry                      D up to 32
===  =============================  ============  ==========================  ==========  ==========

The engine is ``smtbmc bitwuzla`` throughout. The CPU times are the user
and system time that sby gives for each proof, which includes Yosys,
yosys-smtbmc and the solver, in one run of ``make formal FML_ROB_JOBS=1`` on
a shared six-core machine under heavy load, except the cache's fill proof,
which was timed in a later run of ``make formal-proofs FML_PROOFS="tags
hot"`` where the lookup proof took 26 s. The release-order time is the
sum over its tasks, whose largest took 129 s (``slot_queue_rows``), 123 s
(``slot_order``) and 94 s (``fetch_data``). These figures are noisy on a loaded machine. The
task ``released`` took 88 s, 113 s and 139 s in three runs with the same
settings.

The whole target, run without a compiler cache, took the figures below by
``/usr/bin/time``. The Verilator runs were also timed alone with ``make
formal-sims``, once with an empty compiler cache and once with the cache
filled, as ``.ci/run`` sets it up (``OBJCACHE=ccache``).

====================================  ==========  ==========
Run                                   CPU time    Wall time
====================================  ==========  ==========
``make formal FML_ROB_JOBS=1``        1,595 s     2,639 s
``make formal-sims``, empty cache     292 s       354 s
``make formal-sims``, filled cache    97 s        103 s
====================================  ==========  ==========

That run of ``make formal`` still had the bounded check of the fill engine,
which took 39 s of CPU time where its proof now takes 125 s.

Most of the time of ``make formal-sims`` goes into its four Verilator
builds, because the runs themselves took 49 s together. No other stage
builds these testbenches. The cache testbench is the mid build of ``test-hot`` with the
checker bound in, but the test stage compiles it with coverage and other
optimization flags, so the compiler cache shares nothing between the two.

The figure of ``/usr/bin/time`` includes the solvers of every proof that
ends. When sby stops a proof at its time limit, it kills yosys-smtbmc and
the solver without waiting for them, so their time is missing from the
figure. A release-order task given a 40 s limit was counted at 4 s, while
its solver had used at least 13 s when it was killed. A stage that fails
on a time limit therefore reports too little CPU time.

Bitwuzla was compared with Yices, Boolector and Z3 on single release-order
tasks. Yices saved up to 4 s on each of the smallest tasks (``counters``,
``skid``, ``slot_queue``, ``records`` and ``check``), which is within the
noise, but took over twice as long or ran into its limit on ``released``,
``slot_rows`` and ``records_found``. Boolector and Z3 were slower wherever
they were tried. yosys-smtbmc always unrolls for Bitwuzla, and turning off
its check that the assumptions can be met (``--nopresat``) saved nothing,
so the engine keeps its defaults. Simplifying the shared model once more
(``wreduce`` and ``opt -full``) gave 87 s against 113 s on ``released`` and
69 s against 121 s on ``slot_order`` in runs side by side, but 76 s and
85 s against 66 s and 84 s on ``bag_queue`` in alternating runs. Its 24
tasks took 988 s against 1,040 s in one whole run, which is within the
noise, so the model is built as before.

Interaction array and output buffer
===================================

The interaction array is proved against ``fml_ia_model``, a model of its
outputs written from the interaction timing of the interface specification
and the array's unit page. For every sample started through the gate, the
model gives the cycle and contents of the stream start, of every dense
element and of every tile row, with the row's feature, column group and
exact pair mask, and the done flag with the last row. ``fml_ia_chk``
requires the array to match the model in every cycle, including the start
gate. The model places row i of tile t at (t + 1) D + i + K - 2 cycles after
the start, so the last pair write, two cycles later, is at L(F, D). Every
harness takes K from the specification's figures in ``fsh_spec_pkg`` and
never from the design package, and elaboration stops when the design's
``ia_latency_k`` differs from that figure or the array size has none.

``fml_ia_top`` holds the array and a scratchpad stand-in that starts a
sample whenever the gate is open, with any F, and answers every read after
``SPAD_RD_LAT`` cycles with free data. The processing elements and column
combiners are cut to free outputs, because no control signal depends on
them and the arithmetic is checked by simulation.

``fml_out_top`` drives the flatten unit with the same model in place of the
array, with free results and free values in fields whose valid is low, so
the buffer sees exactly what the array was proved to produce. A writer
stand-in takes finished samples at any time, reads every beat of a row in
order, keeps a cycle free after each BF16 read and frees the slot at any
time after the last read response. ``fml_flat_chk`` keeps a record of each
slot (free, filling, full, handed over) and of every position written, and
checks the following in every cycle:

* the RAM writes are exactly those due, ``FLAT_WR_DELAY`` cycles after each
  tile row and dense element: every unmasked lane of a row holds a pair
  i < j < F and is written at P0 + i F - i (i + 1) / 2 + (j - i - 1), in the
  slot of its sample, with the lane's data, and a dense element k at
  position k with its widened value,
* no position is written twice and none at or beyond the row length,
* the write that completes a row lands exactly L(F, D) cycles after the
  start token, and no row completes earlier,
* a start takes only a free slot, ``flat_spad_slot_free`` equals the state
  of the next slot from the second cycle after reset, and writes go only to
  a filling slot,
* a slot is offered to the writer only when its row is complete, and then
  from the next cycle, and it is read and freed only after it was handed
  over and every beat was read back.

Read IDs
========

``fml_id_top`` holds the issuer and both read-data ports of the reorder
buffer, which return the IDs. The index fetch stand-in requests rows of 1 to
17 beats at any position in a page, poisoned or not. A stand-in for the
rest of the reorder buffer frees row-table entries in allocation order, with
their port and beats, at any time after the allocation, and at most four
rows are between request and free. A stand-in for the gradient unit offers
direct reads of 1 to 16 beats at any position in a page on either port,
limited only by the issuer's IDs, so the proof covers direct reads beside
rows. The read memory ``fml_rd_mem`` accepts
addresses at any time and returns one beat a cycle on each port from any
live burst, so bursts interleave and end in any order, with any response.
``fml_id_chk`` tracks each row-burst ID from its address handshake to its
beat with RLAST and requires that an address never carries a live ID or an
ID at or above ``IDS_PER_PORT``, and that a row burst is at most 17 beats
long and stays in its page.

Release order
=============

``fml_rob_top`` holds the issuer and the whole reorder buffer with two read
ports of four IDs each, so the proof includes the logic that the release
order depends on: entry credits and allocation, the row table, the read
ports with the arrival lookup, the bag queue, the release window and the
release pipeline. The index fetch stand-in sends samples of two features at
D of 16, each bag token ahead of its zero to three rows, so every row is one
piece, and it keeps at most four bags between token and release. Each row
request carries its request number in the weight field. The read memory
``fml_rd_mem`` accepts addresses at any time and returns beats of any live
burst on each port, with any response, so rows arrive in any order,
poisoned or failed. The scratchpad counts and the pooling enable move
freely within their rules. ``fml_rob_chk`` requires that every piece
belongs to an open bag and that the rows of a bag leave in request order,
each once, with the first and last row flags in place. Pieces of different
bags interleave freely.

Because the row table, the data store and the bag queue are package
constants, this proof reads the package with 16 entries, 64 data-store
beats and 8 queued bags. The read data and the scale and bias words of the
data store are left free, so the proof covers every value they can take.
The window's small arrays are mapped to flops, because the SMT back end
sees a loop through the slot array's read ports that the netlist does not
have.

The property is proved by 1-induction. The harness holds invariants that
tie the issuer, the row table, the bag queue, the window slots and the
release pipeline to the checker's records. Every bag not yet released is in
exactly one place, and the rows of a bag still to be released sit in order
in allocated entries that are not released. The invariants are grouped
under comment titles, and the proof runs as one sby task per group and one
for the checker. Each task asserts its own group and assumes every other
group one cycle earlier, so the tasks together show that every state that
meets all groups steps only to states that meet all groups, which is one
induction over all of them. The sby file fails when an assertion of the
harness lies outside every group or a group has no task.

``make formal`` runs the tasks ``FML_ROB_JOBS`` at a time with
``fml_rob_tasks.sh``, which builds the model once for all of them and fails
unless every task passes. You can also run one task by hand in
``dv/formal``, for example ``sby -f -d ../../build/formal/rob_slot_order
fml_rob.sby slot_order``, which then builds its own model.

Hot-row cache
=============

``fml_hot_top`` holds the whole cache, ``fsh_hot``, with 4 sets of 2 ways,
16 data-store beats and D up to 32. The command processor stand-in posts
pin, unpin-list and unpin-all jobs of any length with the list anywhere in
memory. The control-read memory takes requests at any time and returns the
beats of any outstanding tag from the next cycle on, in order within a tag
and interleaved between tags, with any data and any response. Row requests
carry any address, format, D, lookup flag and poison, and the issuer takes
them at any time. As the interface specification requires, a job starts
only when no row request is inside the cache, and no row request enters
until the job has ended. Error injection is free.

``fml_hot_chk`` keeps its own copy of every entry from the tag writes. It
marks an entry valid when its row completes without error and clears it on
an unpin or unpin-all. The beats of an entry made valid stay frozen until
the next unpin-all, because unpinned rows keep their beats. An entry written
with an injected flip may hold another row, and the fill engine compares
entries without parity, so it may pin the same row again. Such entries are
left out of the rules below, and a hit in a set with a valid flipped entry
is accepted. The checker requires the following:

* a request that leaves with ``hit`` was looked up, and a valid way of its
  address's set holds its address, format and D at the beat it carries
  (``a_hot_hit``),
* no two valid ways of that set hold the row of a looked-up request
  (``a_hot_one_way``),
* the fill engine allocates only a way that is neither valid nor busy,
  writes the entry in the same cycle, never while another valid or busy way
  of the set holds the same row, and completes only a busy way
  (``a_hot_alloc_free``, ``a_hot_done_busy``),
* every data-store write lands below ``HOT_BEATS`` and outside the frozen
  beats (``a_hot_write_free``).

The harness ties the write-update port of backward jobs off, because an
update rewrites the beats of a valid entry by design, and it holds the
update's pipeline registers idle as an invariant (``a_hot_upd_idle``), so
that the induction does not start from an update in flight. In the simulation run
of the checker, ``a_hot_write_free`` therefore applies to the fill engine's
writes only, and ``fsh_hot_chk`` checks that an update writes exactly the
beats of the hit entry.

The harness also requires that the fill engine changes the tag store only
between the start and the end of a job. The checker reads only the ports of
``fsh_hot_tags`` and ``fsh_hot_data`` and the valid and busy bits, and the
sby files take the cache's sources from ``rtl/fsh.f``. The fill proof's
invariants below name the fill engine's registers, so they must follow any
change to its modules.

Two proofs share the harness. ``fml_tags.sby`` cuts the fill engine's
outputs to the tag store free, assumes the allocation rules and the job rule
above, and proves ``a_hot_hit`` and ``a_hot_one_way`` by 1-induction. Tag
flips are excluded there. Its invariants tie the checker's copy to the tag
RAM and the valid bits, keep the valid or busy ways of a set distinct, and
follow every looked-up request through the three lookup stages and the
output FIFO.

``fml_hot.sby`` runs the whole cache without row requests and proves the
allocation rules, the job rule and ``a_hot_write_free`` by 1-induction (task
``prove``). The list entries are free, at any address, and so are the tag
flips. The fill engine takes no input from the lookup, and the lookup reads
the tag store only while no job runs, so the rules that ``fml_tags.sby``
assumes hold with row requests too.

Fill engine invariants
----------------------

The fill proof rests on invariants of the fill engine's own state.
``fsh_hot_fill_chk`` states each of them as an immediate assertion, which
the proof reads, and as concurrent SVA of the same name, so they also run
in ``test-hot`` and in every ``tb_top`` build. Simulation compiles only
the concurrent forms, because the immediate ones would fire on the random
state before the first reset. The checker is bound to
``fsh_hot`` rather than to the fill engine, because it reads the tag store's
valid and busy bits. It follows every control-read tag from the interface
with the beats still due, and it keeps the beats of every row reported
since the last unpin-all. A slot is live from its allocation until its row
is reported.

========================  ======================================================
Assertion                 Invariant
========================  ======================================================
``a_fill_job``            Outside a job, in the cycle that ends it and in the
                          cycle that clears the store, the entry pipeline, the
                          row tracker, the tags and the control read are idle.
                          A job ends only after its last list entry was taken.
``a_fill_tags``           A tag is busy from its request to its last beat. A
                          pending request has at most 16 beats and never an
                          outstanding tag.
``a_fill_tag_range``      Every beat still due to a row read lands in the beats
                          of its live slot.
``a_fill_slot_reads``     A slot's read count equals its outstanding row reads,
                          plus its last beat in the capture register, plus the
                          reads that the row issuer still has to issue for it.
``a_fill_slot_done``      A live slot is done exactly when its read count is
                          zero.
``a_fill_slot_shape``     A live slot holds an even, non-empty run of beats that
                          ends at or below the fill pointer.
``a_fill_slot_apart``     Two live slots fill different ways and beats that do
                          not overlap.
``a_fill_slot_busy``      The way of a live slot is busy, or its tag write is in
                          flight.
``a_fill_row``            The row issuer works inside the beats of its live
                          slot, and its second read is its last.
``a_fill_row_pending``    A tag write in flight belongs to the row just taken,
                          at the first beat of its slot.
``a_fill_data``           Every data-store write lands in the beats of a live
                          slot.
``a_fill_done``           A completion names a busy way that no live slot
                          holds, with beats below the fill pointer and apart
                          from every live slot's. No beat reported since the
                          last unpin-all lies in a live slot or at or above
                          the fill pointer.
``a_fill_entry_wait``     No tag write is in flight while an entry compares or
                          acts.
``a_fill_entry_row``      A checked entry holds the set of its address, and
                          while it compares or acts, its beat count, even beat
                          count and read count, which the checker computes
                          from the row sizes of the interface.
``a_fill_entry_read``     In a pin job, the valid and busy bits read for a
                          checked entry that compares equal those of its set.
``a_fill_entry_compare``  In a pin job, the duplicate flag, free way and room
                          of a checked entry that acts agree with the tag words
                          it read, with the set's valid and busy bits and with
                          the fill pointer.
``a_fill_max``            The fill pointer is even and at most ``HOT_BEATS``.
========================  ======================================================

Invariants of the harness (``a_fill_glue_*``) tie these views to the proof's
own records. The harness memory's outstanding reads and beats equal the
checker's, and a taken way's tag RAM word equals ``fml_hot_chk``'s copy of
the entry unless a flip was injected into it. An entry that compares or
acts holds the tag RAM words of its set, a live slot holds the first beat
and size of its way's entry in that copy, a completion names the beats that
its slot held, and every beat that ``fml_hot_chk`` freezes was reported.
These are proved together with the rest but run only in the proof, because
they read the model arrays of the RAM wrappers, which builds with the ASAP7
macros do not have, and the harness's own memory.

The proof of ``fml_hot.sby`` took 125 s of CPU time and 216 s of wall time
on a loaded machine in ``make formal-proofs FML_PROOFS="tags hot"``. Before
the invariants were written, ``abc pdr`` was tried on the harness in prove
mode and did not close within a 15-minute limit, and the bounded check had
reached 18 cycles after reset. ``make formal-hot-cover`` runs the cover task
of the harness to 18 cycles. It reaches the first entry made valid, and a
data write after it, at cycle 17, which shows that the harness still lets a
pin job complete. CI does not run it.

Simulation
==========

In simulation each checker evaluates every property in both forms, and
both forms read the same records, so they cannot disagree on what is
expected.

==================  ======================================
Checker             Binds to or reads
==================  ======================================
``fml_ia_chk``      ``fsh_ia``
``fml_flat_chk``    ``fsh_flat``
``fml_id_chk``      the AXI read ports
``fml_rob_chk``     bag tokens, row requests and pieces
``fml_hot_chk``     ``fsh_hot``, at the ports of its tag and
                    data stores
==================  ======================================

The fill engine's invariants are not in this table, because their checker,
``fsh_hot_fill_chk``, is bound in every simulation of the cache.

``tb_fml_out`` runs 40,000 cycles with rates that change every 1,500
cycles, once at the proof size, where it also runs both proof harnesses
with their strengthening invariants, and once with N = 8, D up to 64 and F
up to 16. It fails unless every F was handed over, with dense-first and BF16 rows,
starts in the first cycle of the gate, waits for a slot and hand-over
stalls. ``tb_fml_rob`` runs the issuer and the full-size reorder buffer with
two ports and four IDs for 30,000 cycles, together with both proof
harnesses, and fails unless rows after the first of their bag, page splits
and cycles without a free ID were seen. The release-order checker relies on
the request number in the weight field, so it runs only with the stand-in.
The cache checker is bound into ``tb_hot``, the cache's unit testbench, which
runs once with 64 sets, 2 ways, 256 beats and D up to 128.

Limits
======

The following are not covered by the proofs.

* Reset is applied only at the start. A reset in mid-operation is left to
  the top-level test.
* Only D = 16 is proved, so every tile takes 16 cycles. Other D, other N and
  larger F are checked only by the Verilator runs and the unit tests.
* That the writer reads a slot completely before freeing it is a property
  of the writer stand-in here. The output writer itself is not in any
  proof or run of this suite.
* Control reads are left out of the ID proof. Several control bursts may
  share a tag by design, so only row-burst IDs must not be reissued.
* The ID proof lets entries be freed before their data arrive, which the
  reorder buffer never does, and allows at most four rows between request
  and free.
* The cache's fill proof has no row requests, and its lookup proof cuts the
  fill engine free under its rules. Together they rely on the fill engine
  taking no input from the lookup.
* The cache's lookup proof excludes injected tag flips. The rules for
  flipped entries are checked only by the fill proof and by simulation.
* The invariants that tie the fill engine to the tag RAM contents, the
  harness memory and the records of ``fml_hot_chk`` run only in the proof.
* The release proof uses the reduced package sizes, two features a sample,
  at most three rows a bag and one piece a row. Larger F, longer bags and
  rows of several pieces are checked only by simulation, and so is the data
  in the released pieces, because the read data of the data store is free.
