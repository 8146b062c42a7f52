==============================
Feshie-EMB microarchitecture
==============================

The engine is eleven units in one pipeline, the pinned hot-row cache
between the index fetch and the issuer included, and a twelfth, the gradient
unit, that takes the place of the reorder buffer's release side, pooling,
the scratchpad, the array and the flatten unit during a backward job. Each unit hands the next a token
that carries everything the next unit needs (format, D, bag length, sample,
feature, job slot, flags), so no unit reads the configuration of another and
up to four jobs can be in flight without context tables. The token types are
packed structs in ``fsh_pkg``.

Interfaces between units
========================

Signals are named source_destination_meaning. Every stream is valid/ready
with a registered boundary unless the table says it has no ready. A stream
without a ready is one whose receiver has reserved space for it.

=============  =============  ==============================  =========  ===========
From           To             Signals                         Type       Ready
=============  =============  ==============================  =========  ===========
fsh_cmd        fsh_issue      ``cmd_issue_creq``              creq_t     yes
fsh_idx        fsh_issue      ``idx_issue_creq[3]``           creq_t     yes
fsh_rob        fsh_cmd, idx   ``rob_ctl_resp``                cresp_t    no
fsh_issue      fsh_cmd        ``issue_cmd_ar_*``              tag        no
fsh_cmd        fsh_idx        ``cmd_idx_job``                 job_t      yes
fsh_cmd        fsh_idx        ``cmd_idx_table_*``             table_t    RAM write
fsh_idx        fsh_cmd        ``idx_cmd_half_free[1:0]``      level      -
fsh_cmd        fsh_ow         ``cmd_ow_job``                  job_t      yes
fsh_idx        fsh_issue      ``idx_issue_row``               rowreq_t   yes
fsh_idx        fsh_rob        ``idx_rob_bag``                 bag_t      yes
fsh_issue      fsh_rob        allocation and ID table writes  internal   no
fsh_rob        fsh_issue      entry, line and ID frees        internal   no
fsh_rob        fsh_deq        ``rob_deq_piece``               rel_t      common enable
fsh_deq        fsh_pool       ``deq_pool_piece``              internal   common enable
fsh_pool       fsh_rob, deq   ``pool_pipe_en``                level      -
fsh_pool       fsh_spad       ``pool_spad_vec``               pvec_t     yes (held write)
fsh_spad       fsh_rob        ``spad_rob_granted``            count      -
fsh_spad       fsh_rob        ``spad_rob_written``            count      -
fsh_spad       fsh_ia, flat   ``spad_ia_start``               sample_t   no
fsh_ia         fsh_spad       ``ia_spad_start_ready``         level      -
fsh_flat       fsh_spad       ``flat_spad_slot_free``         level      -
fsh_ia         fsh_spad       ``ia_spad_rd_*``                read       no
fsh_spad       fsh_ia         ``spad_ia_rd_*``                data       no
fsh_ia         fsh_spad       ``ia_spad_release``             pulse      -
fsh_ia         fsh_flat       ``ia_flat_row_*``               tile row   no
fsh_ia         fsh_flat       ``ia_flat_dense_*``             element    no
fsh_ia         fsh_flat       ``ia_flat_done``                sstat_t    no
fsh_flat       fsh_ow         ``flat_ow_sample``              sample     yes
fsh_ow         fsh_flat       ``ow_flat_rd_*``                read       no
fsh_flat       fsh_ow         ``flat_ow_rd_*``                beat       no
fsh_ow         fsh_flat       ``ow_flat_free``                pulse      -
fsh_ow         fsh_cmd        ``ow_cmd_end``                  jend_t     no
fsh_cmd        fsh_ow         ``cmd_ow_cycle``                count      -
fsh_cmd        fsh_spad       ``cmd_spad_inject_*``           register   -
fsh_spad       fsh_cmd        ``spad_cmd_ecc_*``              counters   -
fsh_rob, ow    fsh_cmd        ``rob_cmd_stray``,              pulses     -
                              ``ow_cmd_stray``
fsh_cmd        fsh_grad       ``cmd_grad_job``                job_t      yes
fsh_idx        fsh_grad       ``idx_grad_bag``                bag_t      yes
fsh_idx        fsh_grad       ``idx_grad_row``                rowreq_t   yes
fsh_grad       fsh_issue      ``grad_issue_rd``               drd_t      yes
fsh_rob        fsh_grad       ``rob_grad_beat[P]``            dbeat_t    no
fsh_grad       fsh_ow         ``grad_ow_beat``                gwbeat_t   yes
fsh_grad       fsh_ow         ``grad_ow_end``                 gend_t     yes
fsh_ow         fsh_grad       ``ow_grad_row_done``            pulse      -
fsh_grad       fsh_hot        ``grad_hot_upd``                gwbeat_t   no
fsh_cmd        fsh_grad       ``cmd_grad_inject_*``           register   -
fsh_grad       fsh_cmd        ``grad_cmd_count``              counters   -
=============  =============  ==============================  =========  ===========

Jobs
====

The command processor gives each job one of four job slots (``job`` in every
token). A job slot is reused only after the job's end has reached the
command processor. The job token goes to the index fetch and, separately,
to the output writer, which keeps the job's output address and completes
jobs in order. A rejected job goes only to the output writer, with
``rejected`` set and its error code.

The table array is loaded into one half of the index fetch's table RAM
before the job token is sent. The command processor loads half h only while
``idx_cmd_half_free[h]`` is set, and the index fetch clears it from the job
token until the job's last row request has been issued.

Backward jobs
=============

A backward job is held by the command processor until every earlier job has
completed, so no gather or pin job shares the engine with it. Its table
array loads as for a gather, and its job token goes to the index fetch, the
output writer and the gradient unit. The index fetch walks the bags table by
table and sends bag tokens and row requests to the gradient unit in place of
the reorder buffer and the cache. The gradient unit reads the ``dY``
vectors and destination rows with direct reads: the issuer gives them a
row-burst ID on the port the gradient unit names and splits them at 4 KB,
but they take no row-table entry and no lines, and the reorder buffer passes
their beats straight to the gradient unit with the landing tag and beat of
the request. The gradient unit reserves the landing space before it asks for
a read, so ``RREADY`` stays high. Rows to write go to the output writer as a
beat stream, with the job's status after the last row, and the output writer
reports each row's last B response back, which the gradient unit needs for
its read hold. Every beat the output writer accepts is also copied to the
cache's write-update port. The gradient unit's own structure is described
on its unit page.

Control reads
=============

Control reads go through the issuer on port 0 with ``ARID`` = {1, requester,
tag}. The requesters are the command processor (0), and the index fetch's
offset (1), index (2) and weight (3) streams. A requester issues a read only
when it has space for all its beats, so control responses have no ready. The
reorder buffer passes every R beat with ``ARID[6]`` set to ``rob_ctl_resp``,
and each requester takes the beats with its own requester code. Beats of
different tags can interleave. Several bursts with the same tag can be
outstanding, and their beats return in issue order. The issuer reports every
command-processor read to the command processor (``issue_cmd_ar_valid`` and
the tag) in the cycle after its address is accepted on port 0, and the command
processor takes the start stamp of a job from the descriptor read's report,
less one cycle.

Index fetch
===========

The index fetch walks a job's samples in order and, inside a sample, features
0 to F - 1. For every bag it sends one bag token to the reorder buffer and one
row request per index-list position to the issuer, in the same order, so the
k-th row request of the job belongs to the bag whose rows are counted first.
The bag token carries ``rows``, the number of row requests of the bag, which
is zero for an empty bag and for a bag poisoned without rows. A row request
marked ``poison`` (index out of range, failed index or weight read) issues no
read but still takes a row-table entry. The bag token is sent no later than
the bag's last row request. The reciprocal ``r`` is in the bag token.

Hot-row cache
=============

The hot-row cache (``fsh_hot``) sits on the row-request stream between the
index fetch and the issuer, and turns every ``rowreq_t`` into a
``hotreq_t``. A request of a job that sets ``flags[6]`` is looked up in a
set-associative tag store. A hit carries the first data-store beat of the
pinned copy and, for INT8 and INT4, the corrected scale and bias. The
issuer sends no burst for a hit, and the reorder buffer reads the row's
beats from the cache's data store through its own read port
(``rob_hot_rd_*``), with the same one-cycle latency and held data as its
line stores. Misses, dense-vector requests and poisoned requests pass
through unchanged.

The lookup takes one request a cycle in four stages and hands it to the
issuer through a six-entry FIFO. Its ready is a credit count, so the index
fetch sees a registered ready that does not depend on the tag RAMs.

Pin and unpin jobs are run by the cache's fill engine, which the command
processor starts only when no other job is in flight and which reads its
lists and rows through the command processor's control requester. Because
gather and pin activity never overlap, the tag, side and data RAMs are
single-port RAMs shared by the fill engine and the gather path, and the
fill engine owns the tag store's read port while its job runs.

Reorder buffer
==============

Reservation
-----------

Row-table entries are allocated in row-request order. The issuer reserves a
row-table entry and the row's data-store space on its port before the row's
burst is issued, and frees an ID only on the burst's RLAST. A row that
crosses a 4 KB boundary becomes two bursts on the same port. The port is
chosen by free space. Each port's data store is four banks of 512-bit beats
(beat address mod 4), and a row occupies consecutive beat addresses, so any
three consecutive beats of a row can be read in one cycle.

Row-table size
--------------

The row table has 512 entries (``ROB_ENTRIES``). Entries are freed in
allocation order, so an entry is held until every older entry has been
released, which is well beyond the latency of its own row. In a gather with
hits the index fetch runs ahead through the pinned rows and can keep the
table full, and the table size then sets the rate. The table below gives the rate
into pooling of the cache's gather target (small build, BF16 rows at D = 64,
75% of lookups to pinned rows, 190 to 210 cycles of memory latency), as
measured by ``make measure-hot``. The 320 and 384 rows were measured on
copies of the design whose entry credit was limited to that count.

=======  ===========================  ==================  ===================
Entries  Into pooling (target 0.90)   Mean occupancy      Cycles held
=======  ===========================  ==================  ===================
256      0.839                        255.2               303.5
320      0.914                        319.0               349.1
384      0.971                        380.9               390.0
512      0.978                        412.1               412.2
=======  ===========================  ==================  ===================

At 256 entries an entry is held about L + 99 cycles, where L (204 cycles
here) runs from allocation to the arrival of a missed row. At 512 entries
the issuer allocates one row a cycle and the table does not fill in this
run (its peak is 445), so the release side sets the rate. Entry numbers are
free-running pointers, so the size must be a power of two, and 512 is the
smallest such size that meets the target. Compared with 256 entries it
doubles the RAMs indexed by entry, which are the row fields (512 x 55), the
scale and bias of hits (512 x 64) and the scale and bias of missed rows
(512 x 64 a port). Each of them now takes four ``fakeregfile_128x64``
macros instead of two. The free table (512 x 7) and the arrival and release
flags stay in flops, and the entry credit and every entry number are one bit
wider.

Window admission
----------------

Bags enter the release window strictly in bag order. The bag at the head is
admitted only when all of the following hold.

* Its sample owns a scratchpad slot. The reorder buffer numbers samples in
  order (``serial``) and the sample owns a slot when its serial is below
  ``spad_rob_granted``.
* Enough accumulators are free. A bag with rows needs C = ceil(D/64) of the
  four 64-lane accumulators. An accumulator returns to the free count when
  the bag's last piece into it has been released. The next bag's first piece
  still keeps the spacing rule below, and the pooling unit captures every
  finished chunk as it leaves the adder loop, so the old sum is never
  overwritten before it is read. Empty bags need no accumulator.
* No open bag uses the shared multiplier in the other way. A mean bag is not
  admitted while a weighted-sum bag holds accumulators, and the reverse. A
  weighted-sum bag also waits until ``ROB_MULT_DRAIN`` (``POOL_STAGES``)
  enabled cycles have passed since the last mean piece with rows was
  released, so that the mean multiply of the chunks released before it has
  left the multiplier.

Release
-------

A row of D elements is released as pieces of 64 elements (32 for FP32). Each
piece goes to the accumulator of its 64-element chunk, and an FP32 piece to
one half of it. Every row is released as its full sequence of pieces, also a
poisoned row, whose data are not read. An empty bag is released as C pieces
marked ``empty``, without accumulators. Release picks, round robin, a piece of
a window bag whose row has fully arrived. Two pieces into the same lanes of
the same accumulator are released at least ``FP_ADD_STAGES`` enabled cycles
apart. The release register, the dequantizer and the pooling unit up to its
output form one pipeline that advances when ``pool_pipe_en`` is high, so the
spacing at release is the spacing at the adders.

The piece that completes a sample (the last piece of the last unfinished
bag of a sample whose last bag is in the window) is released only when every
vector of all earlier samples has been written, that is when
``spad_rob_written`` has reached its serial. This keeps a completing write
that is held at the start gate from blocking the rows that an earlier sample
still needs.

A piece carries three beats of the row (the beat holding its first byte and
the two after it) and ``gran``, the 16-byte granule of its first byte in the
first beat.

Pooling unit
============

The pooling unit sums the pieces of each accumulator in release order, which
is index-list order. The first row loads the accumulator. In weighted-sum mode
the term ``w * v`` is formed before the adder. When the last row's piece of a
chunk leaves the adder loop, the chunk is multiplied by ``r`` in mean mode,
rounded to BF16 and written to the scratchpad as one ``pvec_t``. Every piece
reaches the output stage at the same depth, and at most one chunk leaves per
cycle. A finished chunk is taken out of its accumulator as it leaves the
adder loop, so the next bag can load the accumulator right behind it.

Scratchpad
==========

Sample serial k uses slot k mod 2. A slot is granted to the next sample when
the interaction array releases it. The write that completes a sample (the last
chunk of its F-th vector) is held until an output-buffer slot is free and the
sequencer reports that it will be idle when the start delay ends. In the cycle
it is written, the sample start token goes to the interaction array and the
flatten unit.

Interaction latency
===================

The latency constant K of the interface specification is the sum of the
following depths, less one, because the last operand of a sample enters in
the last of its T(F) x D cycles. The values are set in ``fsh_pkg``, and
``ia_latency_k(N)`` returns K.

==================================  ============================  =====
Depth                               Name                          Value
==================================  ============================  =====
start token to the first step       ``IA_START_DELAY``            1
step to read request                ``IA_RD_REQ_STAGES``          1
scratchpad read                     ``SPAD_RD_LAT``               4
response capture                    ``IA_RD_CAPTURE_STAGES``      1
column read after row read          ``IA_COL_READ_OFFSET``        1
element select to feed register     ``IA_FEED_STAGES``            1
PE operand register                 ``IA_PE_INPUT_STAGES``        1
multiplier                          ``BF16_MUL_STAGES``           2
adder loop                          ``FP_ADD_STAGES``             4
partial-sum bus                     ``IA_BUS_STAGES``             1
second and third combiner adder     ``IA_COMBINE_STAGES``         8
deskew                              ``ia_deskew_stages(N)``       N - 1
output register                     ``IA_OUT_STAGES``             1
flatten unit write                  ``FLAT_WR_DELAY``             2
==================================  ============================  =====

RAM wrappers
============

Every RAM sits behind ``fsh_ram_sp`` (one port) or ``fsh_ram_1r1w`` (one
read and one write port). Read data arrives in the cycle after the read and
holds until the next read. In simulation both hold flop arrays. When
``FSH_ASAP7_MACROS`` is defined, as in synthesis and layout, an array over
4,096 bits is tiled from ``fakeram7_256x32`` or ``fakeregfile_128x64``
macros, and smaller ones stay in flops.

The macro branch of ``fsh_ram_1r1w`` registers every write for one cycle, so
a read of the word being written in the same cycle returns the old word, as
the flop array does, and a read in the cycle after a write takes the word
from the write register, because the macro output is undefined when both
ports meet on one word.

Both wrappers drive the macro pins from copies loaded on the falling clock
edge. In ``fsh_ram_1r1w`` these are copies of the write register and drive
the write pins. In ``fsh_ram_sp`` they are copies of the request (enable,
write enable, address and write data) and drive every pin but the clock. The
macro samples the copies at the rising edge that ends the cycle in which they
were loaded, so the timing at the wrapper ports is the same as without them,
and the pins have half a period of hold margin, which covers the late clock
that the macro clock pins get from clock tree synthesis. Note that the
request inputs of a mapped ``fsh_ram_sp`` must therefore settle by the
falling edge, which leaves half a period for the logic in front of them.

The cache's data store is the exception. Its banks set ``DIRECT_SELECT``,
which takes the enables and the address straight to the macro pins and
keeps the falling-edge copies for the write enable and write data only,
because the read select comes from the reorder buffer's release choice late
in the cycle. These pins have a full period for setup, and their hold
margin must come from buffers in layout.

The valid flops and the falling-edge enables of both macro branches are
reset. In ``fsh_ram_1r1w`` a reset drops a write made in the cycle before it,
as well as one made in the cycle in which it is asserted. In ``fsh_ram_sp``
it drops a request made in the cycle in which it is asserted, and a request
made in the cycle before is carried out. A reset asserted between the
falling and the rising edge lowers the macro enable shortly before the macro
clock edge, so the word that the dropped write addresses is undefined.
The flop arrays have no reset and still take these writes. You must treat the
contents as undefined after a reset, as every user does.
