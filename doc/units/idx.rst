=============
Index fetch
=============

The index fetch (``fsh_idx``) turns every accepted job into two streams: one
bag token per bag for the reorder buffer and one row request per index-list
position for the issuer. Both streams run sample-major, features 0 to F - 1
inside a sample, and feature 0 is the dense vector. The unit reads offsets,
indices and weights itself over control reads on port 0 and keeps enough of
them in flight to hide a 200-cycle read latency at one row request a cycle.

A backward job (``job_t.backward`` set) is walked table-major instead: all
bags of table 1 in sample order, then those of table 2, up to table T, with
no dense bag. Its bag tokens and row requests go to the gradient unit
(``fsh_grad``) on their own ports, and nothing reaches the reorder buffer or
the issuer. Offsets, indices and weights are read and checked exactly as for
a gather job. The command processor never lets a backward job share the
unit with another job, so the two kinds of stream never interleave.

The work is split into decoupled stages that talk through queues.

==================  ==================================================================
Module              Job
==================  ==================================================================
``fsh_idx_off``     offset reads for blocks of samples, offset ring
``fsh_idx_walk``    bag walk, offset checks, bag records, row records, list ranges
``fsh_idx_list``    index list fetch, and a second instance for the weight list
``fsh_idx_bag``     bag tokens and reciprocals
``fsh_idx_recip``   iterative reciprocal of long bags
``fsh_idx_row``     row addresses, index checks, row requests, table half release
``fsh_idx_queue``   RAM-backed queue used for the deep record and range queues
==================  ==================================================================

Ports
=====

=========================  =====  ===============  ==========================================
Port                       Dir    Type             Description
=========================  =====  ===============  ==========================================
``clk``                    in     1
``rst_n``                  in     1                asynchronous reset of the control state
``cmd_idx_job_valid``      in     1                job token, never a rejected job
``idx_cmd_job_ready``      out    1
``cmd_idx_job``            in     ``job_t``
``cmd_idx_table_we``       in     1                table RAM write
``cmd_idx_table_half``     in     1
``cmd_idx_table_index``    in     ``TABLE_W``      table t at index t - 1
``cmd_idx_table``          in     ``table_t``
``idx_cmd_half_free``      out    2                half h may be loaded
``idx_issue_creq_valid``   out    3                control reads, element 0 offsets,
                                                   1 indices, 2 weights
``issue_idx_creq_ready``   in     3
``idx_issue_creq``         out    ``creq_t`` x 3
``rob_ctl_resp_valid``     in     1                control read beat, no ready
``rob_ctl_resp``           in     ``cresp_t``
``idx_issue_row_valid``    out    1                row request, to the hot-row cache lookup
``issue_idx_row_ready``    in     1
``idx_issue_row``          out    ``rowreq_t``
``idx_rob_bag_valid``      out    1                bag token
``rob_idx_bag_ready``      in     1
``idx_rob_bag``            out    ``bag_t``
``idx_grad_bag_valid``     out    1                bag token of a backward job
``grad_idx_bag_ready``     in     1
``idx_grad_bag``           out    ``bag_t``
``idx_grad_row_valid``     out    1                row request of a backward job
``grad_idx_row_ready``     in     1
``idx_grad_row``           out    ``rowreq_t``
=========================  =====  ===============  ==========================================

The parameters ``D_MAX`` and ``F_MAX`` are only checked at elaboration. The
offset ring must hold two blocks of ``F_MAX`` - 1 tables. Control responses
are registered once at the unit boundary and shared by the three requesters,
and every output leaves a FIFO or a skid buffer.

Jobs and table RAM
==================

An accepted job token is written into a register file indexed by its job
slot, and the slot number enters an order FIFO. Later stages carry only the
slot and read the job fields they need from the register file. This is safe
because the command processor reuses a slot only after the job's end has
reached it, long after the last row request and bag token have left.

The table RAM write port feeds three copies of the table RAM, each
``fsh_ram_1r1w`` of 128 entries (two halves of 64) holding only the fields
its reader needs: the offset address for the offset fetch, the format and the
index and weight addresses for the walker, and the base, row count and format
for the row stage.

``idx_cmd_half_free[h]`` falls in the cycle after the job token for half h
is taken. It rises again when the row stage retires the job's end record,
which the walker queues after the job's last bag. The row stage retires it
only once every row request before it has left the output FIFO. The half is
therefore released when the job's last row request has left and the walker
has read the half for the last time. If the job ends with bags that have no
rows, their tokens must first enter the token queue, so a stalled reorder
buffer can delay the release by a few cycles.

Offset fetch
============

Offsets are read one beat at a time. A beat holds K offsets, 16 of INT32 or 8
of INT64, and a block of K samples of every table uses one beat per table.
Bag s of table t needs offsets s and s + 1, so the last sample of a full
block also needs the first offset of the next block. A job therefore reads
floor(B/K) + 1 beat blocks per table and walks ceil(B/K) sample blocks. When
B is a multiple of K the final beat block holds only offset B.

The beats land in a ring of 128 entries. The offset fetch reserves T
consecutive entries for each beat block before it issues that block's T
reads, so the ring always holds the current block and the next one, even at
T = 63. A copy of the first 8 bytes of every beat is written into a second
RAM, so the walker reads offset s from the block's beat and offset s + 1 from
the next block's copy in the same cycle. Each entry has an arrival flag and
an error flag in flops. Up to 16 offset reads are in flight, one per tag.

The walker frees a block's entries after the last sample of the block, one
per table step, in ring order. A final beat block without samples is freed
in one step after the job's last bag, so entries always return to the ring in
the order they were reserved.

A backward job is fetched as T jobs of one table each, table after table.
Every beat block then holds one entry, and the block descriptor names its
table. A table's final beat block without samples directly follows the
table's last sample block in the ring, so the walker frees both entries
together at that block's last sample. Because the fetch runs ahead across
table boundaries, the offsets of table t + 1 are already in flight while the
walker finishes table t, and the 16 offset tags keep up to 256 INT32 samples
or 128 INT64 samples of offsets ahead of the walker.

Bag walk
========

The walker takes the sample blocks in order and steps through samples and
features, one bag a cycle. A table bag waits until its offset entries have
arrived. The walker then reads the ring and its table RAM copy, picks the two
offsets and checks them in the next two cycles.

An offset is out of range when it is negative or, for INT64, at or above
2^32. An offset from a failed read is not checked, because its value has no
meaning. The bag is poisoned with ``OFFSET_ERR`` when a good offset is out
of range or both are good and decrease, and otherwise with ``RD_ERR`` when
either offset came from a failed read. A poisoned bag has no rows.

In a backward job the walker takes one step per sample, for the table of
the current block, and never a dense step.

For every bag the walker queues a bag record for the token stage. For the
dense vector and for every bag with rows it also queues a row record, and for
a table bag with rows it queues its position range to the index list and, in
weighted-sum mode, to the weight list. A job end record follows the job's
last bag. The walker issues a step only when every queue it may write has
room for it and for the two steps ahead of it in the pipeline.

Index and weight lists
======================

Each list instance takes ranges (list base, first position, length, entry
width) in bag order and returns one entry a cycle in the same order. It
issues control reads of at most 16 beats that never cross a 4 KB boundary,
and only when it has reserved an order entry and a data slot for every beat
of the read.

Beats land in a pool of 128 data slots of 512 bits, each taking the lowest
free slot, and the slot number is written into a 64-entry order ring at the
beat's place in read order. The consumer walks the order ring, so it sees the
beats in bag order whatever order they return in. A 4-byte entry is
sign-extended to 64 bits.

Consecutive bags of one table usually continue one list. When a bag ends in
the middle of a beat, the consumer keeps that slot for the table instead of
freeing it. The walker marks a range as a continuation when the previous
range of its table came from the same job and no poisoned bag of that table
lay between them, so the new range starts exactly where the held beat left
off. If the new range starts inside a beat, it reads from the held slot and
only the beats after it are fetched. With 4-byte indices and short bags most
bags then need no read at all. A table keeps at most one held slot, and the
first range of a job frees every held slot of earlier jobs. The first bag
of a backward job is a table bag, so its range itself marks the job's start.
In table-major order consecutive ranges of a table follow each other
directly, and a table's held slot stays until the job ends.

The read issue logic also merges ranges that follow each other in memory,
which happens with one table, into longer reads. A pending run of beats
grows while its reads wait for a tag, and each read takes up to 16 of them.

A long bag is read in pieces. The issue stage stops while no data slot is
free and goes on as the consumer frees slots, so a bag of any length up to
2^32 - 1 passes through the 128 slots without further buffering.

Row requests
============

The row stage takes row records in order through a two-record prefetch, so
the next record's table fields are read from its RAM copy while the current
record is still issuing rows. Each cycle it can issue one row. A table row
takes one index entry, and one weight entry in weighted-sum mode. A dense row
takes none. Its address starts at ``dense_addr`` for sample 0 and then steps
by D times 4 or 2 bytes.

The row computation is a five-stage pipeline: record and entries, index
check, product of index and pitch in 16-byte units (32 by 7 bits), address
(48-bit add), and then beats and scale position. The rows enter an 8-entry
output FIFO, and the stage issues only with room for every row in flight.

The row sizes of every format, dense rows included, come from functions of
``fsh_pkg`` that follow the interface specification, section Rows. The
issuer and the reorder buffer take the row's size in beats from ``beats``,
so no other unit computes a row size.

=======================  ================================================  ==============
Function                 Result                                            Stage
=======================  ================================================  ==============
``row_pitch_units``      pitch in 16-byte units, the row size rounded up   product
``row_bytes``            row size in bytes, scale and bias included        beats
``row_payload_bytes``    bytes of the elements, so the offset of the       scale position
                         scale in the row
``fmt_quantized``        set for INT8 and INT4, gives ``sb_en``            scale position
=======================  ================================================  ==============

An FP8 row is D bytes with no scale or bias, so its pitch is D and
``sb_en`` is clear.

========================  =======================================================
Field                     Value
========================  =======================================================
``addr``                  ``base + index * pitch``, or the dense row address
``fmt``, ``dim``          the table's format (BF16 or FP32 for the dense row) and the
                          job's dim code
``hot_lookup``            the job's ``hot_lookup`` for table rows, 0 for the dense row
``beats``                 beats from the beat holding ``addr`` to the row's last byte,
                          ceil((o + ``row_bytes``) / 64) at byte offset o in the beat
``sb_en``                 set for INT8 and INT4 rows, clear for every other format
``sb_beat``, ``sb_word``  beat and 8-byte word of ``addr + D`` (INT8) or
                          ``addr + D/2`` (INT4), zero when ``sb_en`` is clear
``weight``                the weight in weighted-sum mode, 1.0 otherwise
``poison``, ``err``       set as described below
========================  =======================================================

The format, dim code and lookup flag ride along the row pipeline. The lookup
flag is kept per job slot next to ``dense_addr`` and is read when the row
enters the pipeline, so the row record queue does not carry it. The hot-row
cache downstream looks up only requests with ``hot_lookup`` set that are not
poisoned.

An index from a failed read gives ``RD_ERR`` and is not range-checked. An
index that is negative, at or above 2^32 or at or above ``rows`` gives
``IDX_RANGE``, and only a good index in range with a failed weight read
gives ``RD_ERR``. A poisoned row request carries the address fields of row 0
of its table and weight 1.0, so its fields never depend on bad data.

A backward job's rows are FP32 rows of a destination table, so ``addr`` is
``base + index * 4D``, ``beats`` is D/16 and ``hot_lookup`` is clear (the
command processor clears the job's flag). Every row request carries the
job's backward flag through the output FIFO, which selects ``idx_grad_row``
or ``idx_issue_row`` at its output. The bag token stage does the same in its
skid buffer.

The last row of a bag is issued only after the bag's token has left the
unit. The token stage pulses once for every token with rows, and the row
stage keeps the count of such tokens that are ahead of their last row.
Earlier rows of a bag may leave before its token.

Bag tokens and the reciprocal
=============================

The token stage forms ``bag_t`` from the bag record and the job fields and
sends it through a skid buffer. ``meta.serial`` is always 0. ``rows`` is the
number of row requests of the bag (1 for the dense vector, 0 for an empty or
poisoned bag). ``poison`` and ``err`` describe only offset errors, which are
the errors that leave a bag without rows. Index and weight errors travel in
the row requests, because the token may leave before the bag's indices have
been read.

``recip`` is fp32(1/L) for a mean-mode table bag with 1 <= L and no poison,
and 1.0 for every other bag. For L up to 32 it comes from the constant table
``fsh_idx_recip_pkg``, which ``rtl/fsh_idx_recip_pkg.py`` generates with
exact rational arithmetic. Longer bags go to the shared iterative unit
``fsh_idx_recip``.

The iterative unit normalizes L to a divisor Ln in [2^31, 2^32) and runs a
restoring division of 2^31 by Ln, one quotient bit a cycle, for 27 bits. The
top bit is set only when L is a power of two, and the result is then exact.
Otherwise bits 25 to 2 are the significand, bit 1 is the round bit, and bit
0 with the final remainder forms the sticky bit, which gives round to
nearest even. The exponent is 95 plus the leading zero count of L, one more
for a power of two. A division takes 31 cycles from start to result. A bag
above 32 rows issues at least 33 rows, so the unit keeps pace with a stream
of long mean bags, and bag tokens normally run well ahead of their rows.

Buffering
=========

==========================  ===========================  ===========================
Structure                   Size                         Bounds
==========================  ===========================  ===========================
offset ring                 128 x 512 bits + 128 x 64    offset lead, two blocks at
                                                         T = 63
offset tags                 16, one beat each            offset reads in flight
sample block queue          32 entries                   blocks ahead of the walker
bag record queue            8 entries                    tokens ahead of the walker
row record queue            256 entries (RAM)            bags between walker and rows
list range queue            256 entries (RAM) per list   ranges between issue and use
list data slots             128 x 512 bits per list      beats held or in flight
list order ring             64 entries per list          beats in flight, in order
list tags                   16 per list                  list reads in flight
token lead count            10 bits                      tokens ahead of last rows
==========================  ===========================  ===========================

Decisions
=========

Where the interface specification leaves a choice, the unit does the
following.

* The bag token's ``poison`` and ``err`` cover offset errors only. Index
  range errors and failed index or weight reads are marked on the row
  requests, and the pooling unit merges them into the bag.
* A failed offset read is not range-checked, and a bag with both an offset
  error and a failed offset reports ``OFFSET_ERR``, the lower code.
* A failed index read is not range-checked. A failed weight read of an index
  that is out of range reports ``IDX_RANGE``, the lower code.
* A poisoned row request has the address, beats and scale position of row 0
  and weight 1.0.
* ``recip`` is 1.0 for dense, empty, poisoned, sum and weighted-sum bags.
* The data of a failed control read beat is never used, so the streams do not
  depend on it.
* The table RAM half is released once the job's last row request has left
  and the walker has passed the job's last bag.
* A beat read for one bag serves the next bag of the same table in the same
  job. You must not change an index or weight list while a job that uses it
  is in flight.

Performance
===========

The table gives the sustained row request rate measured by ``make test-idx``
with a 200 to 216 cycle control read latency, out-of-order return and no
output stalls, counted from the 2,000th row to the last.

=================================================================  ============
Case                                                               Rows a cycle
=================================================================  ============
32 lookups a bag, 8 tables, an INT32 job then an INT64 weighted    0.9998
1 lookup a bag, 63 tables, INT32                                   0.93
8 lookups a bag, 63 tables, INT64                                  0.60
backward, 32 lookups a bag, 8 tables, weighted, INT32              1.0000
backward, 32 lookups a bag, 8 tables, weighted, INT64              1.0000
backward, 1 lookup a bag, 63 tables, INT32                         0.9998
=================================================================  ============

Other sizes run as suites named ``sweepT_L_W`` (T tables, L lookups a bag,
W = 1 for INT64 indices) when you list them in ``IDX_RUNS`` with model seed
8, simulator seed 18 and ``+jitter=16``, for example
``make test-idx IDX_RUNS=sweep8_1_1:8:18:+jitter=16``. They give 1.0 for 2, 4
and 8 lookups at 63 tables with INT32 indices, for 16 lookups at 63 tables
with INT64 indices, and for one table with 1 or 8 lookups and either index
width. They give 0.58 to 0.68 for 1 to 8 lookups with INT64 indices and 8
or 63 tables. With 8-byte
indices and fewer than 16 lookups a bag,
almost every bag of a many-table job needs one new index beat, and the 16
index tags then limit the unit to about 16 beats, or 128 indices, per read
latency. That is 0.6 rows a cycle at 200 cycles, close to what two read ports
deliver for rows of four beats.

Verification
============

``make test-idx`` first checks the committed reciprocal table against its
generator and tests ``fsh_idx_recip`` alone on 6,130 lengths (1 to 2,048,
every power of two and its neighbours, random lengths and 2^32 - 1) against
exact rounding.

The unit testbench then replays suites written by ``dv/unit/idx/idx_model.py``.
The model builds the jobs, the memory image and the failing beats, and
predicts every bag token and row request from the interface specification.
The testbench answers control reads from a memory with a set latency, random
extra delay, reordering and interleaving of beats, ready stalls and response
gaps, and returns zero data with an error on the chosen beats. It loads the
table halves and sends jobs as the command processor would, a backward job
only once every earlier job has left the unit and the next job only once
the backward job has, stalls both
outputs at random, and compares both streams field by field. It also checks
that the last row of a bag never leaves before the bag token, that a table
half stays busy until the job's last row and comes free soon after, that
every read is aligned, at most 16 beats long, inside one 4 KB page and
within the memory image, and that no live tag is reused. At the end of every
run every offset ring entry must be free and every list data slot free or
held for a next job. The bound checkers
of the unit, its list fetch, offset fetch and row stage, the FIFOs, the skid
buffer and the RAMs run in every test.

=================  ====================================================================
Suite              Content
=================  ====================================================================
``mixed``          25 jobs per seed, B up to 300, T up to 63, all seven formats in every
                   mode, INT32 and INT64, empty bags, decreasing, negative and too large
                   offsets, indices equal to ``rows``, negative and above 2^32,
                   tables with no rows, failing offset, index and weight beats, mean
                   bags above 32. Run with four seeds and stall mixes, one of them
                   with a reset after 30,000 cycles and a full rerun from the first
                   cycle after it.
``fp8``            one job for each D from 16 to 256, each with an E4M3, an E5M2 and an
                   INT8 table of 64 rows at a 4 KB-aligned base, indices 0 to 63 in turn,
                   so that FP8 rows start at every granule offset and some end exactly
                   at a 4 KB boundary. At least 1,000 rows of each FP8 format must be
                   compared.
``long``           bags of about 3,000 and 5,000 lookups, far beyond every buffer
``big``            B = 65,535 with INT64 and INT32 offsets, mostly empty bags
``rate``           the rate target, which must reach 0.99 rows a cycle, and a check
                   that the second job's first offset read comes before the first
                   job's last row request
``sweep``          rate measurements at 63 tables, printed only
``backward``       22 jobs per seed, 15 or 16 of them backward between gather jobs,
                   with T = 1 and T up to 63, B up to 300, empty bags, decreasing and
                   out-of-range offsets, out-of-range indices, failing offset, index
                   and weight beats, INT32 and INT64, every mode and batches that end
                   on a beat boundary. Run with two seeds and stall mixes, one with a
                   reset after 20,000 cycles. The testbench checks that every bag and
                   row leaves on the port of its job's kind.
``backward_rate``  one backward job, which must reach 0.99 rows a cycle, with INT32
                   (``backward_rate0``) and INT64 (``backward_rate1``) lists
``bsweep``         the backward rate at 63 tables, printed only
=================  ====================================================================

Every suite prints the rows it compared for each format, and a wrong row
request is reported with its format, its D and the first field that
differs. The model sets ``hot_lookup`` in two jobs of every three, so both
values of the lookup flag are compared in every suite. Bags longer than about 5,000 lookups are not simulated. The
counters that carry lengths and beat counts are sized for 2^32 - 1 lookups.
