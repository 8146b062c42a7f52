==================
Formal proofs
==================

Five properties of the engine are proved with SymbiYosys at small sizes: a
2 by 2 interaction array, D of 16, F from 2 to 6 and four row-burst IDs a
read port. Each checker states its properties twice over one set of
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

All five are proved for every reachable state by 1-induction, with
strengthening invariants in the harnesses.

===  =============================  ============  ==========================  ==========  ==========
#    Property                       Harness       Sizes                       Depth       Time
===  =============================  ============  ==========================  ==========  ==========
1    Each row is released once, in  fml_rob_top   2 ports, 4 IDs a port, 16   proved      9 min
     order within its bag                         entries, up to 3 rows a                 in 24 tasks
                                                  bag
2    No live row-burst ID is        fml_id_top    2 ports, 4 IDs a port       proved      3 s
     reissued
3    Each pair i < j is produced    fml_ia_top,   N = 2, D = 16, F = 2 to 6   proved      50 s, 36 s
     once, at its flattened index   fml_out_top
4    The last output-buffer write   fml_ia_top,   N = 2, D = 16, F = 2 to 6   proved      50 s, 36 s
     lands L(F, D) cycles after     fml_out_top
     the sample start
5    No output slot is written      fml_out_top   N = 2, D = 16, F = 2 to 6   proved      36 s
     between the completion of
     its row and its free
===  =============================  ============  ==========================  ==========  ==========

The engine is ``smtbmc bitwuzla`` throughout. Times are wall-clock times
from ``make formal`` with the default two release-order tasks at a time
(``FML_ROB_JOBS``), held to three cores of a loaded eight-core machine. The
release-order time runs from its model build to the end of its last task,
and its 24 tasks took 12 minutes together. The proofs run side by side, so
the release-order proof sets the length of ``make formal``, which took 10
minutes with its Verilator runs. Run one task at a time, the release-order
proof took 26 minutes of wall time and 23 minutes of CPU together with its
Verilator run.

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
rows are between request and free. The read memory ``fml_rd_mem`` accepts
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
==================  ======================================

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
* The release proof uses the reduced package sizes, two features a sample,
  at most three rows a bag and one piece a row. Larger F, longer bags and
  rows of several pieces are checked only by simulation, and so is the data
  in the released pieces, because the read data of the data store is free.
