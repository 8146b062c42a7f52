=====================================
Row request issuer and reorder buffer
=====================================

The issuer (``fsh_issue``) turns row requests into AXI read bursts and the
reorder buffer (``fsh_rob``) lands the returning beats and releases every row
as a sequence of pieces in bag order. Row requests reach the issuer through
the hot-row cache lookup as ``hotreq_t``, and a row that hits the cache is
released from the cache's data store instead of a read port's line store. Together they keep the read ports
busy while rows of different bags return in any order. The reorder buffer
is split into the read-data ports (``fsh_rob_rport``, one per read port) and
the release window (``fsh_rob_win``) with its bag queue (``fsh_rob_bagq``).

Reservation
===========

A row request is accepted only when the issuer holds everything the row
will need: a row-table entry, consecutive data-store beats on one port and
one ID on that port (two when the row crosses a 4 KB page). The issuer keeps
these as credits and takes them in the cycle it accepts the request.

The row's size in beats is the ``beats`` field of the row request, which the
index fetch computes for every format. The issuer takes the data-store
credit, the 4 KB split and the burst lengths from it, and passes it to the
reorder buffer with the allocation as the number of beats the row expects.
Neither unit computes a row size of its own.

=====================  ==============  ===========================================
Credit                 Reset value     Returned by
=====================  ==============  ===========================================
row-table entries      512             entry free, in allocation order
data-store beats       512 a port      entry free, with the row's port and beats
row-burst IDs          IDS_PER_PORT    ID free, on the burst's RLAST
=====================  ==============  ===========================================

Entries are numbered in row-request order. The port is the one with more
free data-store beats among the ports that can take the row, and ties
alternate. A poisoned request takes an entry but no port, no beats and no
ID, and issues no read. A hit (``hit`` set on a request that is not
poisoned) is taken the same way, so it needs only a row-table entry. A row that crosses a 4 KB page is queued once and
leaves as two bursts on the same port, the first up to the page end.

Each port has a two-row queue and an address register. The concrete ID is
picked when a burst is loaded into the address register, as the lowest idle
ID of the port. The credit taken at reservation guarantees that one exists.
On port 0 the address register is shared round robin between row bursts and
control reads, and the four control requesters are served round robin among
themselves, so neither kind can starve the other.
In the cycle after an address of the command processor is accepted on
port 0, the issuer raises ``issue_cmd_ar_valid`` with the read's tag on
``issue_cmd_ar_tag``, and the command processor takes its start stamps from
it.

Messages between issuer and reorder buffer
==========================================

All messages leave registers and need no ready, because the receiver always
has room. The structs are in the issue and reorder buffer block of
``fsh_pkg``.

============================  =========  ===============================================
Signal                        Type       Meaning
============================  =========  ===============================================
``issue_rob_alloc``           alloc      row-table entry, port, hit flag, first beat,
                                         beats, granule, bursts, poison, error,
                                         weight, and the scale and bias of a hit
``issue_rob_burst[p]``        burst      ID-table write after ``ARVALID`` and
                                         ``ARREADY``, also for control reads
``rob_issue_free``            free       entry returned, with its data-store beats
``rob_issue_id_free_id[p]``   ID         row-burst ID returned after RLAST
============================  =========  ===============================================

The allocation register is written in the cycle the row enters the port
queue, so the row table is written before the burst can leave. The ID-table
write follows the address handshake by one cycle and every beat is
registered once before its ID is looked up, so the table is written before
the first beat is looked up. The Murphi message model relies on both.

Data store and ID tables
========================

Each port has 512 beats of 512 bits in four banks of 128 beats, bank = beat
address mod 4. A row takes consecutive beat addresses (modulo 512), so any
three consecutive beats of a row are in three different banks and are read
in one cycle. Beats are written in the same cycle pattern on both ports, a
beat a cycle each, and reads never touch a beat that is being written,
because a row is read only after it has fully arrived and the space of a
released row is reused only after the release read.

The R channel is registered, then its ID is looked up in the port's ID
table, and the beat is written in the next cycle. The ID table holds, per
ID, the row-table entry, the data-store address of the next beat and the
beat that carries the scale and bias. The beat address is incremented on
every beat, so beats of different IDs may interleave freely. The scale and
bias word (``sb_word`` of the request, a 64-bit word of beat ``sb_beat``) is
written into the port's scale-and-bias RAM, indexed by entry, in the cycle
its beat is written.

Only INT8 and INT4 rows have a scale and bias, and only their requests set
``sb_en``. For every other format, FP8 included, nothing is written into the
scale-and-bias RAM, the release reads none and the pieces carry a scale and
bias of zero.

A beat with ``RID[6]`` set goes to ``rob_ctl_resp`` when a control read is
outstanding on its ID. Several control bursts can share one ID
({requester, tag}), for example the pieces of a table array split at a
4 KB page, and AXI returns them in issue order. The reorder buffer
therefore counts the bursts outstanding on each control ID. The count is
raised by the ID-table write and lowered by RLAST, and it holds up to
seven bursts (``ROB_CTL_BURSTS_W``). A table array needs at most five. A
row-burst ID carries one burst at a time and keeps an outstanding flag. A
beat on an ID without a burst outstanding, a row ID at or above
``IDS_PER_PORT``, or a control ID on port 1 is dropped and pulses
``rob_cmd_stray``.

Row completion is kept in flops, one count of incomplete bursts and one
error flag per entry. SLVERR or DECERR on any beat sets the error flag, and
the row's pieces carry ``poison`` and ``RD_ERR``. The last burst of a row
raises a completion event that the release window snoops one cycle later.

Hot-row cache hits
==================

A hit is allocated with ``hot`` set, no bursts and no port. Its first beat
is the cache's data-store beat of the row (``hotreq_t.beat``), and ``beats``
is the row's beat count as for a miss, because the cache keeps the row at
its byte offset in the same number of beats. The allocation field ``beat``
is ``ROB_FIRST_BEAT_W`` (10) bits wide to hold either kind of beat, and a
line-store beat uses its low 9 bits. With no bursts the entry counts as
arrived from allocation, as a poisoned row does, but its pieces are read.
Its free carries ``data`` clear, so it returns no line-store beats.

The scale and bias of a hit come from the lookup (``hotreq_t.sb``) and are
written at allocation into a scale-and-bias RAM of the reorder buffer,
indexed by entry, which only the allocation writes. Every hit writes it, and
only INT8 and INT4 pieces read it, at release like the ports' RAMs.

The cache's data store has four banks by beat mod 4, like a line store,
and its read data arrive in the cycle after the read and are held until the
bank's next read. A hit piece therefore reads its beats in the selection
cycle through ``rob_hot_rd_en`` and ``rob_hot_rd_addr`` and takes them in the
same release stages as a line-store piece, with the same latency and under
the same ``pool_pipe_en``, so the dequantizer cannot tell the two apart.

=====================  ====  ==========================  ===========================================
Port                   Dir   Width                       Meaning
=====================  ====  ==========================  ===========================================
``rob_hot_rd_en``      out   ``HOT_BANKS``               read bank b
``rob_hot_rd_addr``    out   ``HOT_BANKS`` x 8           beat / 4 of the beat read from bank b
``rob_hot_rd_check``   out   ``HOT_BANKS`` x 8           codewords of bank b to check
``hot_rob_rd_data``    in    ``HOT_BANKS`` x 512         corrected beat, a cycle after the read
``hot_rob_rd_ue``      in    ``HOT_BANKS``               a checked codeword was uncorrectable
=====================  ====  ==========================  ===========================================

Codeword k of a beat is bytes 8k to 8k + 7. A piece checks the codewords
that hold the row's element bytes within the piece, from its first byte
(``gran`` times 16 in its first beat) to the end of the piece or of the
elements, whichever comes first. The window computes that end per slot from
the format, D and piece number (``check_end`` of the read). Over the pieces
of a row every element codeword is checked exactly once. The scale and bias
bytes, bytes before the row's first byte and bytes past its last element
are never checked. When ``hot_rob_rd_ue`` is set on a bank that the piece
read, the piece leaves with ``poison`` set and ``ECC_UE`` merged into its
error, lowest code first.

Note that the poison is per piece, and the pooling unit keeps it per
chunk. A double error in a bag with more than one chunk therefore reaches
the scratchpad on the chunk that holds the piece only, and the scratchpad
counts the bag once as poisoned whichever of its chunks carried it.

Direct reads
============

During a backward job the gradient unit reads its ``dY`` vectors and
destination rows through the issuer's row path as direct reads (``drd_t``
on ``grad_issue_rd``). A direct read names its port, its landing tag and
the landing beat of its first beat. The issuer takes one or two row-burst
ID credits on that port (two when the read crosses a 4 KB page) and no
row-table entry and no data-store beats, because the gradient unit has
reserved its own landing space. The read is then queued in the port's row
queue like a row and leaves as one or two bursts with ``ARID`` bit 6 clear.
The second burst of a split read lands at the request's landing beat plus
the beats of the first. The ID-table write carries ``direct`` set, the tag
in ``entry`` and the landing beat in ``beat``, and the ID is freed on RLAST
as for a row.

A direct read and a row that fit the same port meet in the port's queue
input. The direct read goes first, and when a row was kept waiting the next
meeting goes to the row, so neither can starve the other. A row may still
take the other port in the same cycle. Control reads share port 0 with both
kinds as they share it with rows.

In the read-data port a direct ID is marked in the ID table. Its beats skip
the line store, the scale-and-bias RAM and the row-completion flops, and
leave on ``rob_grad_beat[p]`` two cycles after the R handshake, the same
latency as a control response. ``RREADY`` stays high.

===========================  ====  =========  ================================================
Port                         Dir   Type       Meaning
===========================  ====  =========  ================================================
``grad_issue_rd_valid``      in    1          direct read offered, held until taken
``issue_grad_rd_ready``      out   1          from the skid buffer of the issuer
``grad_issue_rd``            in    drd_t      port, address (64-byte aligned), beats 1 to
                                              16, landing tag and beat
``rob_grad_beat_valid[p]``   out   1          a direct beat on port p, no ready
``rob_grad_beat[p]``         out   dbeat_t    tag, landing beat (the burst's beat plus the
                                              beats before it), ``RRESP[1]`` as ``err``,
                                              RLAST as ``last``, data
===========================  ====  =========  ================================================

Window admission
================

Bag tokens wait in a 256-entry queue, then take one of four window slots
in bag order. The queue is a ``fsh_ram_1r1w`` with two output registers, so
a token takes three cycles to pass an empty queue. It holds enough tokens
for the index fetch to fill the 512 row-table entries with bags of two rows
or more. With bags of one row the queue, not the row table, limits how far
the index fetch runs ahead. The reorder buffer numbers samples itself. The serial starts at 0
after reset and advances at every bag whose feature is 0, which you must
therefore send first in every sample. The oldest slot not yet admitted is
admitted when all of the following hold in the same cycle:

* ``spad_rob_granted`` minus its serial, modulo 8, is 1 to 4,
* for a bag with rows, enough accumulators are idle,
* no accumulator is held by a bag that uses the multiplier the other way,
  mean against weighted sum,
* for a weighted-sum bag, at least ``ROB_MULT_DRAIN`` (12) enabled cycles
  have passed since the last mean piece with rows was released.

An admitted bag with rows gets the C lowest idle accumulators, chunk c on
the c-th of them. A slot that is waiting for admission already fetches its
row heads, so its first piece can leave two cycles after admission.

An accumulator returns to the idle set when the bag's last piece into it is
released, that is the last row's piece of its chunk, or in FP32 the last
row's second half (or its only half, when D ends in the first half of the
chunk). It counts as idle from the next cycle. The next bag's first row
loads the accumulator without reading it, and the spacing counters below
keep its first piece ``FP_ADD_STAGES`` enabled cycles behind the last piece
of the previous bag, so the pooling unit can take the finished chunk as it
leaves the adder loop.

The mean multiply of a finished chunk borrows the weight multiplier about
eight enabled cycles after the chunk's last piece, so the last rule keeps a
weighted piece from meeting a mean chunk there. ``ROB_MULT_DRAIN`` is set to
``POOL_STAGES`` to leave room for changes in the pooling unit. A mean bag
needs no wait, because its chunks reach the multiplier after every earlier
weighted piece.

Row numbers
===========

The window must know when a row of a slot has been allocated. Rows are
numbered with a 36-bit count in request order. A slot fetches its next row
once the allocation count is ahead of the row's number by 1 to 2^35. The
count is wide because a token can run ahead of allocation by the rows of up
to four window bags of up to 2^32 rows each. Comparing entry numbers alone
would mistake an older row in the same entry for the wanted one.

Release
=======

Each slot keeps the heads of its next two rows (row-table fields, arrival
and error flags), fetched from the row table one per cycle and tracked by
the completion events. A slot can release when it is admitted and its
current row has arrived, or when it holds an empty bag. Pieces are chosen
round robin among such slots, one per enabled cycle.

The piece that completes a sample is held until ``spad_rob_written`` minus
its serial, modulo 8, is 0 to 3, that is until every earlier sample has been
written. This is the last piece of the last unfinished bag of a sample
whose last bag has entered the window. Its chunk makes the completing write
of the sample, and the scratchpad holds that write at its start gate until
the interaction array can take the sample. Held there, it would stop the
common enable in front of rows that an earlier sample still needs. The
other bags of the sample, including its last bag up to its final piece,
release freely, so the next sample overlaps the write of the previous one.

================  ===================  =====================================
Format            Elements a piece     Bytes a piece
================  ===================  =====================================
FP32              32, ``half`` set on  128
                  odd pieces
FP16, BF16        64                   128
INT8              64                   64
INT4              64                   32
FP8 E4M3, E5M2    64                   64
================  ===================  =====================================

A row of D elements gives ceil(D/32) pieces in FP32 and ceil(D/64)
otherwise. The first byte of piece k is at the row's granule offset plus k
times the bytes a piece. The window takes the bytes a piece, as a shift of
16-byte granules, from ``piece_gran_shift`` of ``fsh_pkg``. The piece
carries the beat holding its first byte, the two beats after it (those
inside the row are read) and ``gran``.
``last_piece`` marks the last piece of a row. An empty bag gives C pieces
with ``empty``, ``first_row`` and ``last_row`` set and no accumulator.
Poisoned rows, and rows of poisoned bags, are released in full but their
data are not read. ``err`` is the lowest nonzero code of the bag's, the
request's, and ``RD_ERR`` for a failed read.

A piece into an accumulator sets a counter for the lanes it uses (both
halves, or one half in FP32) to ``FP_ADD_STAGES`` minus 1. The counters
count down in enabled cycles and a piece may leave only when its counters
are zero. The selection, the data-store read and the release register form
the first three stages of the common-enable pipeline, so nothing moves
while ``pool_pipe_en`` is low and the spacing at release is the spacing at
the adders.

Free scheme
===========

Accumulators are freed by the release itself, as described under window
admission. A row is marked released when its last piece is selected. A tail pointer
walks the row table in allocation order, one entry a cycle, and returns
each released entry with its port and beats. Because every port allocates
its beats in the same order, this frees each port's data store in order
and no space is lost. Space is held a little longer than needed when a
younger bag finishes first, which costs capacity but cannot deadlock: the
oldest unreleased row belongs to the oldest unfinished bag, which holds a
slot and depends only on older bags.

Murphi models
=============

Two models in ``model/`` are run by ``make model`` (rumur, outside CI).

================================  =================  ================
Model                             States             Time (8 threads)
================================  =================  ================
``issue_rob_messages``            349,416            about 10 s
``rob_release``                   2,928,636          about 3 min
================================  =================  ================

The message model has two ports, two IDs a port, two row-table entries,
two data-store beats a port and one control tag with up to two one-beat
bursts outstanding. The memory returns any beat of any live burst with or
without an error, control bursts in issue order, and may send one stray
beat. It checks that no live ID is reissued, that every beat reaches its
own row, that errors are not lost, that rows are released once and in
order, that entries, beats and IDs are conserved, and that the engine can
always drain. It leaves out the port choice (any port that fits is tried),
burst lengths above two beats, the scale and bias, and the timing between
the allocation, the address and the ID-table write, which it takes as the
order stated above. A run with three entries takes about eight minutes,
so it was cut to two.

The release model is cycle accurate. It has three bags, two mean bags in
sample 0 and a weighted-sum bag that forms sample 1, up to two rows a bag,
one or two chunks a bag, three entries, two window slots with two queued
row heads each, two accumulators, a spacing of two enabled cycles, a
multiplier drain of two enabled cycles and a 16-value row count. Every
cycle it may allocate a row (poisoned or not), complete one row, offer a
token, grant a slot, write a bag and enable or stall the pipeline. The
scratchpad accepts the write that completes a sample only after the earlier
sample is written. The model checks that rows are released after they
arrive, once and in bag order, that bags are admitted in order and under
the admission rules, that a piece goes only to its own bag's accumulator,
that no weighted piece leaves while the drain runs, that a sample is
completed only after the earlier one is written, that entries are
conserved, and that the run always completes. It leaves out the data
store, the free of data-store beats, a second completion in one cycle, FP32
halves, the modulo-8 serials and the fact that the allocation reaches the
reorder buffer one cycle after the issuer takes it. Freeing accumulators at
every row, dropping the drain or dropping the completion hold each
makes the release model fail.

Neither model found a fault in the design as written. While writing the
release model two hazards had to be settled, and the model shows that
removing either handling breaks the design:

* A completion event in the cycle a fetched row head is written into its
  slot must be merged into that write. Without it the row is never seen
  as arrived and the run deadlocks.
* The allocation flag of a slot is recomputed for the next row in the
  cycle the slot fetches, otherwise the following row is fetched before it
  is allocated.

Both are covered by random timing in the unit test, and the second also by
a directed case in which bag tokens run far ahead of a 600-row bag.

Unit test
=========

``make test-rob`` builds the issuer and reorder buffer with two ports and 64
IDs (all phases with seed 1, the mixed phase with seed 2) and with one port
and four IDs (mixed, ctl_shared, hot and direct phases, seed 3). The testbench checks
every piece against a model written from the specification. Its pooling
model writes a bag's vector 20 enabled cycles after the bag's last piece
(``+write_lat``), and its scratchpad grants the slot of sample s + 2 a fixed
30 cycles (20 in the throughput runs) after sample s is written.

================  ==========================================================
Phase             Case
================  ==========================================================
mixed             random formats (all seven), D, modes, bag sizes,
                  poisoned requests and bags, failed beats shared by two
                  rows, out-of-order and interleaved return, address and
                  pipeline stalls, control reads on all requesters, stray
                  beats, and 20% of the table rows hitting the cache until
                  it is full
hot               every format at D = 16, 32, 64, 96, 176 and 256, 60% of
                  the table rows hitting four pinned rows of each format
                  and D (one at each granule offset), a quarter of the
                  pinned rows with a double error in a codeword of their
                  elements or in one outside them, and failing memory
                  beats under hit rows
ctl_shared        two control bursts on one command tag split at 4 KB and
                  three on one index tag, eight of each, among other tags'
                  beats and row traffic
split             24 samples of FP32 at D = 256, INT8 at D = 176, and E4M3
                  and E5M2 at random D from 32 to 256, with rows across
                  4 KB pages and one failed. One row of every FP8 sample
                  ends exactly at a page boundary below a failing beat.
int8_d16          INT8 rows at D = 16 completing on both ports in one cycle
slverr_last       SLVERR on a bag's last row, returned after the next bag
full              every entry reserved and both data stores full
rate              release rate with every row present: INT8 D = 64 with four
                  bags, BF16 D = 128 with two, FP32 D = 16 with one
admission         mean and weighted-sum jobs, held ``spad_rob_written``,
                  slow slot grants and slow vector writes
starve            first table row of samples 0 and 1 returned 3,000 cycles
                  late, two features, D = 16 and D = 256
far_ahead         a 600-row bag with tokens ahead of allocation
direct            300 direct reads of 1 to 16 beats on both ports beside
                  control reads and strays, then 150 beside rows of three
                  formats, with reads across 4 KB and 3% failing beats
================  ==========================================================

The testbench models the cache's read port as an array of pinned beats
with a double-error flag per codeword. It answers a read a cycle later with
the beat and with ``ue`` for a flagged codeword that the read checks, and
holds both until the bank's next read. The pinned copies hold other bytes
than memory, so a hit released from memory would fail the data check. At
the end of each phase every codeword of a pinned row must have been checked
once per hit if it holds the row's elements and never otherwise. The hot
phase fails unless a hit piece is poisoned and a read passes an unchecked
double error.

The testbench computes the row size, the pieces and their byte offsets for
all seven formats. Every piece of a row without a scale and bias must carry
a scale and bias of zero, and a wrong piece is reported with its format, D
and the first field that differs. A read past the end of an FP8 row that
ends at a page boundary would fetch the failing beat above it and poison
the row, which the testbench does not expect. The split phase fails unless
an FP8 row crosses a page, and each run prints how many FP8 rows cross a
page and how many FP8 pieces it checked. The issuer's checker
``fsh_issue_chk`` is bound in both builds, so its row burst assertions run
on every row.

A direct beat must arrive on the port its read named with the read's tag,
the landing beat, data, error flag and RLAST that the testbench computes
from the request, exactly once. The direct phase fails unless a read is
split at 4 KB, a beat fails and a read is taken while a control read waits.
``fsh_issue_chk`` checks that the bursts of every direct read appear in
request order on the named port with the split, lengths and landing beats
of the request, and ``fsh_rob_chk`` that a direct ID's beats go to the
gradient unit two cycles after the handshake and never into a line store.

The checkers assert that a hit takes no port queue, no ID and no burst, is
allocated without bursts, port or poison, and gets no read beat, that its
entry returns no line-store beats, and that the cache is read only in an
enabled selection of a hit piece, never with a line-store read, with the
piece in the first release stage in the next cycle and codewords checked
only on banks read. The proof harnesses that hold the issuer and the reorder
buffer send no hits and tie the cache's read data and error flags to zero,
so the proofs cover misses only.

``make test-rob_gather`` measures release throughput with 180 to 220 cycles
of memory latency, random return order and 10% address stalls, with seed 4.
Both cases must reach 0.9 pieces a cycle.

================  ===================================================  ==============
Case              Job                                                  Pieces a cycle
================  ===================================================  ==============
throughput        BF16 D = 128, three features, 32 rows a table bag    0.969
throughput_short  BF16 D = 128, 16 features, 4 rows a table bag        0.948
================  ===================================================  ==============

The table is for the default write latency of 20 enabled cycles. With
``make test-rob_gather ROB_WRITE_LAT=12`` the throughput case gives 0.970,
and with ``ROB_WRITE_LAT=40`` it gives 0.968. The remaining loss is at bag
changes and at the dense bag of every sample. Note that a single bag at
D = 128 releases at half rate, because its two accumulators each take a
piece only every ``FP_ADD_STAGES`` cycles. A modified copy of the reorder
buffer that held the whole last bag of a sample at admission until the
previous sample was written, instead of only its completing piece, left one
bag releasing for the write latency of every sample and gave 0.84.

A one-off build with a 16-entry bag queue reached only 0.70 in the short
case, because the tokens then cover about 80 rows, fewer than a 200-cycle
latency needs. Rows of one piece (FP32 up to D = 32, the other formats up to
D = 64) are limited by the read IDs instead. At 64 IDs a port and 200 cycles
of latency the two ports can carry at most 128 rows a latency, about 0.64
rows a cycle. A one-off run of INT8 rows at D = 64 with 8 rows a bag gave
0.61 whatever the bag queue depth.
