=========================
Feshie-EMB interface
=========================

Feshie-EMB gathers embedding rows from memory, pools every bag into one
vector, keeps the pooled vectors of a sample in an on-chip scratchpad and
writes the strict upper triangle of their pairwise dot products to memory.
Software describes the work as jobs in a descriptor ring. The engine runs on
one clock and reports every job in a completion queue.

This document is the specification of everything that is visible at the
ports and registers. It is complete enough to write a reference model and a
testbench from. The internal organisation is described in the
microarchitecture document.

.. code-block:: text

    AXI4-Lite -> cmd --job--> idx --row requests--> issue ==AR==> read ports
                  ^            | bag tokens           |              || R
                  |            v                      v              vv
                  |           rob <------ reservations ------------- rob
                  |            | row chunks in bag order
                  |            v
                  |           deq --> pool --> spad ==> ia --> flat --> ow ==AW/W/B==> write port
                  +------------------- job end, status ---------------------+

Build parameters
================

The parameters are set when the block is built and can be read back from the
``BUILD0`` to ``BUILD3`` registers.

==================  =======  ==============  =======================================
Parameter           Default  Supported       Meaning
==================  =======  ==============  =======================================
``NUM_RD_PORTS``    2        1, 2            AXI4 read ports
``IDS_PER_PORT``    64       4 to 64         row-burst IDs per read port
``ARRAY_N``         16       2, 8, 16        interaction array is N by N
``D_MAX``           256      16 to 256       largest embedding dimension
``F_MAX``           64       6 to 64         largest feature count, dense included
``HOT_SETS``        256      16 to 256       sets of the hot-row cache, a power of 2
``HOT_WAYS``        4        2 to 4          ways of every set
``HOT_BEATS``       1024     256 to 1024     64-byte beats of the cache's data store,
                                             a multiple of 4
``GRAD_WORDS``      128      16 to 128       accumulator words of each group, a power
                                             of 2
``GRAD_SETS``       64       4 to 64         sets of each group, a power of 2
``GRAD_WAYS``       4        1 to 4          entries of every set
==================  =======  ==============  =======================================

Ports
=====

Every port is synchronous to ``clk``. AXI signal names follow the AXI4
specification with the prefixes ``s_axil_`` (register slave),
``m_axi_rd_`` (read masters) and ``m_axi_wr_`` (write master). The read
master signals are packed arrays with one element per port, port 0 in the
lowest bits.

=======================  ===========  ========  =====================================
Port                     Direction    Width     Description
=======================  ===========  ========  =====================================
``clk``                  in           1         400 MHz clock
``rst_n``                in           1         active-low reset, asynchronous assert
``irq``                  out          1         level interrupt
``s_axil_awvalid``       in           1         register write address
``s_axil_awready``       out          1
``s_axil_awaddr``        in           12        byte address, bits 1:0 ignored
``s_axil_awprot``        in           3         ignored
``s_axil_wvalid``        in           1         register write data
``s_axil_wready``        out          1
``s_axil_wdata``         in           32
``s_axil_wstrb``         in           4         byte enables, honoured
``s_axil_bvalid``        out          1         write response, always OKAY
``s_axil_bready``        in           1
``s_axil_bresp``         out          2
``s_axil_arvalid``       in           1         register read address
``s_axil_arready``       out          1
``s_axil_araddr``        in           12
``s_axil_arprot``        in           3         ignored
``s_axil_rvalid``        out          1         read data, always OKAY
``s_axil_rready``        in           1
``s_axil_rdata``         out          32
``s_axil_rresp``         out          2
``m_axi_rd_arvalid``     out          P         read address, P = ``NUM_RD_PORTS``
``m_axi_rd_arready``     in           P
``m_axi_rd_araddr``      out          48 x P    64-byte aligned
``m_axi_rd_arid``        out          7 x P
``m_axi_rd_arlen``       out          8 x P     beats minus one
``m_axi_rd_arsize``      out          3 x P     always 6 (64 bytes)
``m_axi_rd_arburst``     out          2 x P     always INCR
``m_axi_rd_rvalid``      in           P         read data
``m_axi_rd_rready``      out          P         high outside reset
``m_axi_rd_rid``         in           7 x P
``m_axi_rd_rdata``       in           512 x P
``m_axi_rd_rresp``       in           2 x P
``m_axi_rd_rlast``       in           P
``m_axi_wr_awvalid``     out          1         write address
``m_axi_wr_awready``     in           1
``m_axi_wr_awaddr``      out          48        64-byte aligned
``m_axi_wr_awid``        out          7         always 0
``m_axi_wr_awlen``       out          8         at most 15
``m_axi_wr_awsize``      out          3         always 6
``m_axi_wr_awburst``     out          2         always INCR
``m_axi_wr_wvalid``      out          1         write data
``m_axi_wr_wready``      in           1
``m_axi_wr_wdata``       out          512
``m_axi_wr_wstrb``       out          64        always all ones
``m_axi_wr_wlast``       out          1
``m_axi_wr_bvalid``      in           1         write response
``m_axi_wr_bready``      out          1         high outside reset
``m_axi_wr_bid``         in           7
``m_axi_wr_bresp``       in           2
=======================  ===========  ========  =====================================

Read IDs
--------

Bit 6 of ``ARID`` separates the two kinds of read. With bit 6 clear the read
is a row burst and bits 5:0 are the row-burst ID, below ``IDS_PER_PORT``.
With bit 6 set it is a control read (descriptor, table array, offsets,
indices or weights). Control reads use port 0 only, never cross a 4 KB
boundary and are at most 16 beats long. A row burst is at most 17 beats long
and never crosses a 4 KB boundary. The engine issues at most one address per
port per cycle. Beats of different IDs may be interleaved by the memory and
bursts of different IDs may complete in any order.

``RREADY`` and ``BREADY`` are high in every cycle outside reset, so the
engine never stalls its memories. An R beat or B response whose ID has no
transaction outstanding is dropped and sets ``STATUS.PROTO_ERR``.

Reset
=====

There is one clock domain and one reset. ``rst_n`` is asserted
asynchronously and released through a two-flop synchronizer, so the logic
leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises.
While the logic is in reset every ``valid`` and ``ready`` output is low, and
no transfer is accepted on any port. The first transfer that can be accepted
is in the cycle in which the synchronized reset is released, which is the
second rising edge after ``rst_n`` rises. An AXI4-Lite write or read
presented from that edge on is accepted.

``rst_n`` must also reset the AXI subsystem on the engine's ports. A response
for a burst issued before the reset must not arrive after it. If one arrives
while no transaction is outstanding on its ID, it is dropped and flagged as
described under read IDs. If a transaction is outstanding on its ID, the
engine cannot tell it apart and takes it as that transaction's response (a
stale B response, for example, completes the oldest write burst), so the
result of the job is undefined.

After reset every register holds its reset value, the ring is empty
(``RING_HEAD`` and ``RING_TAIL`` are zero), the completion queue is empty,
no job is in flight, the ECC and cache counters are zero, the cycle counter
is zero and the hot-row cache is empty. A reset in the middle of a pin job
leaves no row pinned. A reset in the middle of a backward job is described under
Backward scatter-add.

Registers
=========

The register file is 32 bits wide. Byte strobes are honoured for writes.
A write to ``CQ_POP`` or to a counter that a write clears acts whatever its
byte strobes. Bits that the table does not name read as zero and ignore
writes.
Reads and writes to unmapped addresses complete with OKAY, reads return zero
and writes are ignored. A read and a write accepted in the same cycle are
independent, and the read returns the value from before the write.

======  ======================  ======  ======  ==================================================
Offset  Name                    Access  Reset   Description
======  ======================  ======  ======  ==================================================
0x000   ``ID``                  RO      see     0x46534801
0x004   ``BUILD0``              RO      build   [7:0] ``NUM_RD_PORTS``, [15:8] ``IDS_PER_PORT``,
                                                [23:16] ``ARRAY_N``, [31:24] ``F_MAX``
0x008   ``BUILD1``              RO      build   [15:0] ``D_MAX``, [23:16] completion queue depth
                                                (16), [31:24] jobs in flight (4)
0x00C   ``BUILD2``              RO      build   [11:0] ``HOT_SETS``, [15:12] ``HOT_WAYS``,
                                                [31:16] ``HOT_BEATS``
0x010   ``CTRL``                RW      0       [0] ``ENABLE``, [1] ``STOP``, [2] ``IRQ_EN``
0x014   ``STATUS``              mixed   0x1     [0] ``IDLE`` (RO), [1] ``PROTO_ERR`` (W1C),
                                                [2] ``DOORBELL_ERR`` (W1C), [3] ``CQ_FULL`` (RO),
                                                [6:4] jobs in flight (RO)
0x018   ``BUILD3``              RO      build   [15:0] ``GRAD_WORDS``, [23:16] ``GRAD_SETS``,
                                                [27:24] ``GRAD_WAYS``
0x020   ``RING_BASE_LO``        RW      0       ring address bits 31:6, bits 5:0 read as zero
0x024   ``RING_BASE_HI``        RW      0       [15:0] ring address bits 47:32
0x028   ``RING_SIZE``           RW      0       [15:0] ring entries
0x02C   ``RING_TAIL``           RW      0       [15:0] doorbell, index of the next free entry
0x030   ``RING_HEAD``           RO      0       [15:0] index of the next descriptor to fetch
0x040   ``CQ_COUNT``            RO      0       [4:0] entries in the completion queue
0x044   ``CQ_TAG``              RO      0       job tag of the oldest entry
0x048   ``CQ_INFO``             RO      0       [7:0] error bits, [11:8] first error code,
                                                [21:16] first error feature
0x04C   ``CQ_ERR_SAMPLE``       RO      0       [15:0] first error sample
0x050   ``CQ_POISONED``         RO      0       poisoned bags of the job
0x054   ``CQ_START_LO``         RO      0       start stamp bits 31:0
0x058   ``CQ_START_HI``         RO      0       start stamp bits 63:32
0x05C   ``CQ_END_LO``           RO      0       end stamp bits 31:0
0x060   ``CQ_END_HI``           RO      0       end stamp bits 63:32
0x064   ``CQ_POP``              WO      -       any write removes the oldest entry
0x070   ``ECC_INJECT``          RW      0       [6:0] first bit, [14:8] second bit, [16] ``ARM``,
                                                [17] ``TWO``
0x074   ``ECC_CORRECTED``       RW      0       corrected single-bit errors, a write clears
0x078   ``ECC_UNCORRECTED``     RW      0       double-bit errors, a write clears
0x080   ``CYCLE_LO``            RO      0       cycle counter bits 31:0, latches bits 63:32
0x084   ``CYCLE_HI``            RO      0       bits 63:32 latched by the last ``CYCLE_LO`` read
0x090   ``HOT_LOOKUPS``         RW      0       row requests looked up, a write clears
0x094   ``HOT_HITS``            RW      0       lookups that hit, a write clears
0x098   ``HOT_ENTRIES``         RO      0       valid cache entries
0x09C   ``HOT_FILL``            RO      0       data-store beats used (the fill pointer)
0x0A0   ``HOT_ECC_CORRECTED``   RW      0       cache codewords read with a corrected error,
                                                a write clears
0x0A4   ``HOT_ECC_UNCORR``      RW      0       cache codewords read with an uncorrectable
                                                error, a write clears
0x0A8   ``HOT_TAG_PARITY``      RW      0       lookups that found a valid way with a tag
                                                parity error, a write clears
0x0AC   ``HOT_INJECT``          RW      0       [6:0] first bit, [14:8] second bit, [16]
                                                ``ARM``, [17] ``TWO``, [19:18] target,
                                                [22:20] data codeword
0x0B0   ``GRAD_CONTRIB``        RW      0       lookups that contributed, a write clears
0x0B4   ``GRAD_MERGED``         RW      0       contributions added into an existing entry,
                                                a write clears
0x0B8   ``GRAD_ROWS``           RW      0       rows written by backward jobs, a write clears
0x0BC   ``GRAD_GROUPS``         RW      0       groups closed with an entry, a write clears
0x0C0   ``GRAD_ECC_CORR``       RW      0       accumulator codewords read with a corrected
                                                error, a write clears
0x0C4   ``GRAD_ECC_UNCORR``     RW      0       accumulator codewords read with an
                                                uncorrectable error, a write clears
0x0C8   ``GRAD_STALLS``         RW      0       cycles lookups waited for an accumulator
                                                word, a write clears
0x0CC   ``GRAD_HOLDS``          RW      0       cycles a row read waited for a B response,
                                                a write clears
0x0D0   ``GRAD_INJECT``         RW      0       [6:0] first bit, [14:8] second bit, [16]
                                                ``ARM``, [17] ``TWO``, [22:18] codeword
0x0D4   ``HOT_UPDATED``         RW      0       pinned rows updated by backward jobs, a
                                                write clears
======  ======================  ======  ======  ==================================================

Descriptor ring
---------------

The ring holds ``RING_SIZE`` descriptors of 64 bytes at ``RING_BASE``.
Software writes descriptors at the tail and then writes the new tail index to
``RING_TAIL``. The engine fetches the descriptor at ``RING_HEAD`` when all of
the following hold: ``ENABLE`` is set, ``STOP`` is clear, ``RING_HEAD`` differs
from ``RING_TAIL``, fewer than four jobs are in flight, no pin, unpin or backward job
is in flight, and the completion queue entries plus the jobs in flight are
fewer than 16. ``RING_HEAD`` then
advances by one and wraps from ``RING_SIZE`` minus one to zero. It can
advance before the descriptor has been read, so you must leave a descriptor
and its table array unchanged until the job's completion entry has been
written. The same holds for the job's offset, index and weight lists, its
dense matrix and the table rows, because a list beat can be read once and
serve several bags. A job is in
flight from its descriptor fetch until its completion entry is written.

A ``RING_TAIL`` write of a value at or above ``RING_SIZE`` is ignored and sets
``DOORBELL_ERR``. Writes to ``RING_BASE_LO``, ``RING_BASE_HI`` and ``RING_SIZE``
take effect only while ``ENABLE`` is clear and ``IDLE`` is set, and are ignored
otherwise. A ``RING_SIZE`` write that takes effect also sets ``RING_HEAD`` and
``RING_TAIL`` to zero.

``STOP``, like a clear ``ENABLE``, keeps the engine from fetching further
descriptors, and jobs in flight run to completion. ``IDLE`` is set when no job is in flight and no descriptor
fetch is outstanding, so software quiesces the engine by setting ``STOP`` and
waiting for ``IDLE`` before a reset.

Completion queue and interrupt
------------------------------

The completion queue holds 16 entries in ring order. ``CQ_*`` registers show
the oldest entry and read as zero when the queue is empty. A ``CQ_POP`` write
removes that entry and is ignored when the queue is empty. When an entry is
written and popped in the same cycle, the count stays the same and the read
registers show the next entry from the following cycle on. ``irq`` is high
while ``IRQ_EN`` is set and ``CQ_COUNT`` is not zero.

A completion entry holds the job tag, one error bit for every error kind seen
in the job (bit k for error code k + 1), the first error's code, sample and
feature, the number of poisoned bags, and two cycle stamps. The entry of a
pin or unpin job uses the same fields for its list entries, as described
under Pinned hot-row cache.

The cycle stamps are values of the cycle counter. The counter is zero in the
first cycle out of reset, the cycle that begins at the second rising edge of
``clk`` after ``rst_n`` rises, and increases by one in every later cycle. A
``CYCLE_LO`` read returns the counter value in the cycle its read address is
accepted. The start stamp of a job is the counter value in the cycle the
address of its descriptor read is accepted on port 0 (``ARVALID`` and
``ARREADY`` both high). The end stamp is the value in the cycle the last
write response of the job is accepted (``BVALID`` high). A job that writes
nothing, such as a rejected job, has an end stamp no earlier than its start
stamp and the end stamp of the job before it, and no later than the cycle
its completion entry is written. Within that range its end stamp is not
specified. End stamps of jobs with writes follow ring order, but the
end stamp of a job without writes can be later than that of the next job.

ECC injection
-------------

The scratchpad keeps every pooled vector in chunks of 64 elements, chunk c
holding elements 64c to 64c + 63. A chunk is stored as N scratchpad words of
64/N elements (N is ``ARRAY_N``), and every 64 data bits of a word, four
elements, form one 72-bit codeword with 8 check bits.

A write that sets ``ARM`` makes the scratchpad flip bit ``ECC_INJECT[6:0]``,
and also bit ``ECC_INJECT[14:8]`` when ``TWO`` is set, of the next 72-bit
codeword it writes. That codeword holds elements 0 to 3 of the next
pooled-vector chunk written. Bit positions 0 to 63 are data, element e of
the codeword in bits 16e to 16e + 15, and 64 to 71 are check bits. ``ARM``
clears when the flip has been applied.

A single flipped bit is corrected on every read and changes no output. Two
flipped bits make every element of the word that holds the codeword NaN
wherever it is used, that is elements 0 to 64/N - 1 of the chunk, and the
job reports ``ECC_UE`` at the vector's sample and feature.

The chunks of one pooled vector are written in element order, and only the
chunk that completes a sample is ever held (see Interaction timing). Chunks
of different vectors can be written in any order, so you can aim the flip
at a vector only when no other vector can be written before it. For
example, arm the injection with the engine idle and then submit a job of one
sample whose table rows return a few thousand cycles after its dense vector.
The first chunk of the dense vector then takes the flip.

The counters count every codeword read with an error. A tile reads each
codeword of the features in its block row and its block column once, a
diagonal tile reads its block once, and the dense vector copied to the
output with dense-first takes no read of its own. A codeword of feature f is
therefore read once by every tile (I, J) with I or J equal to floor(f / N).
The counters saturate at all ones.

Jobs and memory layout
======================

All multi-byte fields are little-endian. All addresses are byte addresses of
48 bits. Every base address in a descriptor or table entry must be 64-byte
aligned.

Job descriptor
--------------

======  ======  ==================  ============================================
Offset  Size    Field               Meaning
======  ======  ==================  ============================================
0x00    4       ``tag``             copied to the completion entry
0x04    2       ``batch``           samples B, 1 to 65,535
0x06    1       ``tables``          tables T, 1 to ``F_MAX`` - 1; F = T + 1
0x07    1       ``flags``           [1:0] mode (0 sum, 1 mean, 2 weighted sum),
                                    [2] INT64 indices and offsets,
                                    [3] BF16 output, [4] dense first,
                                    [5] BF16 dense vectors, [6] look rows up in
                                    the hot-row cache, [7] zero
0x08    2       ``dim``             D, 16 to ``D_MAX`` in steps of 16
0x0A    1       ``kind``            0 gather, 1 pin, 2 unpin listed rows,
                                    3 unpin all, 4 backward
0x0B    5       reserved            ignored
0x10    8       ``dense_addr``      dense matrix, B rows of D elements
0x18    8       ``out_addr``        output rows
0x20    8       ``table_addr``      table array of T entries, or the list of a
                                    pin or unpin job
0x28    24      reserved            ignored
======  ======  ==================  ============================================

The fields above describe a gather job (kind 0). Pin and unpin jobs use only
``tag``, ``batch``, ``kind`` and ``table_addr``, as described under Pinned
hot-row cache, and ignore the other fields. A backward job reads them as
described under Backward scatter-add.

Table entry
-----------

======  ======  ==================  ============================================
Offset  Size    Field               Meaning
======  ======  ==================  ============================================
0x00    8       ``base``            first row
0x08    4       ``rows``            row count, unsigned
0x0C    1       ``format``          table format, 0 to 6
0x0D    1       reserved            ignored
0x0E    2       ``dim``             must equal the job's D
0x10    8       ``index_addr``      index list
0x18    8       ``offset_addr``     offset list, B + 1 entries
0x20    8       ``weight_addr``     FP32 weights, read in weighted-sum mode only
0x28    24      reserved            ignored
======  ======  ==================  ============================================

Table t of the array (t = 1 to T) is feature t. Feature 0 of every sample is
the dense vector.

Table formats
-------------

The ``format`` byte of a table entry selects how the table's rows are stored.

==========  ============  ======================================================
Code        Format        Element
==========  ============  ======================================================
0           FP32          IEEE 754 binary32
1           FP16          IEEE 754 binary16
2           BF16          bfloat16
3           INT8          unsigned 8-bit value q with the row's scale and bias
4           INT4          unsigned 4-bit value q with the row's scale and bias
5           FP8 E4M3      OCP 8-bit floating point, E4M3
6           FP8 E5M2      OCP 8-bit floating point, E5M2
7 to 255    reserved      the job is rejected with ``DESC_INVALID``
==========  ============  ======================================================

Every table has its own format, so one job can use all seven formats. Each
format can be used in every pooling mode, with INT32 and INT64 indices,
with weights and with FP32 or BF16 output. The dense vector has only the
two formats FP32 and BF16, selected by ``flags[5]``.

Descriptor checks
-----------------

A job is rejected with ``DESC_ERR`` when its descriptor or table array read
returns SLVERR or DECERR on any beat. A descriptor whose ``kind`` is above 4
is rejected with ``DESC_INVALID`` and completes as a rejected gather job. The
checks of pin and unpin jobs are given under Pinned hot-row cache. A gather
job is rejected with ``DESC_INVALID`` when any of the following holds:
``batch`` is zero, ``tables`` is zero or above ``F_MAX`` - 1, ``dim`` is not
a multiple of 16 in the range 16 to ``D_MAX``, the mode is 3, ``flags[7]`` is
not zero, a base address in the descriptor is not 64-byte aligned or is at or above 2^48, a table ``format``
is above 6, a table ``dim`` differs from the job's, or a table address is not
64-byte aligned or at or above 2^48 (``weight_addr`` is checked in
weighted-sum mode only). A rejected job reads no offsets, indices or rows and
writes nothing. It still completes in ring order, with the error bit and the
first error set to its code at sample 0 and feature 0, and with ``tag`` taken
from the descriptor, or zero when the descriptor itself could not be read.

Bags
----

The offset list of a table holds B + 1 entries of the job's index width, as
signed integers. The bag of sample s in table t is the index-list positions
``offsets[s]`` up to but not including ``offsets[s+1]``. Bag length
L = ``offsets[s+1]`` - ``offsets[s]``. The bag is poisoned and has no rows when
an offset it uses is negative or at or above 2^32, or when L is negative
(``OFFSET_ERR``), or when an offset it uses came from a read that returned
SLVERR or DECERR (``RD_ERR``). No index, weight or row is read for such a bag.

Indices are signed integers of the index width. An index below zero or at or
above the table's ``rows`` (an index equal to ``rows`` is out of range)
poisons the bag with ``IDX_RANGE``, and no row read is issued for it. An
index or weight that came from a failed read poisons the bag with ``RD_ERR``.
An offset or index that came from a failed read is not range-checked and
gives ``RD_ERR`` only. The other lookups of such a bag are still looked up
and read. Weights are FP32 values at ``weight_addr`` + 4 x position.

Rows
----

The row of index i is at ``base + i * pitch``. The pitch is the row size
rounded up to 16 bytes.

==================  =================================  ==========================
Format              Row contents                       Row size
==================  =================================  ==========================
FP32                D elements                         4D
FP16                D elements                         2D
BF16                D elements                         2D
INT8                D bytes, FP32 scale, FP32 bias     D + 8
INT4                D/2 bytes, FP32 scale, FP32 bias   D/2 + 8
FP8 E4M3, E5M2      D bytes, element k in byte k       D
==================  =================================  ==========================

An INT4 byte holds element 2k in bits 3:0 and element 2k + 1 in bits 7:4.
Quantized values q are unsigned (0 to 255 or 0 to 15). An FP8 row has no
scale or bias, so its pitch is D bytes, which is a multiple of 16.

A row of S bytes whose first byte is at byte o of its 64-byte beat is read
in ceil((o + S) / 64) beats. When those beats cross a 4 KB boundary, the row
is read as two bursts, and the first ends at the boundary. The rule is the
same for every format. For example, row 31 of an FP8 table at 0x10000 with
D = 128 is the 128 bytes up to 0x10FFF, read as one burst of two beats, and
an FP8 row at D = 64 and o = 0 takes one beat where an INT8 row takes two.

The dense vector of sample s is at ``dense_addr + s * D * size``, where size
is 4 for FP32 and 2 for BF16 dense vectors.

Output rows
-----------

The output row of sample s is at ``out_addr + s * pitch``. A row holds E
elements of 4 bytes (FP32) or 2 bytes (BF16 output), where E is
F(F-1)/2 without dense-first and D + F(F-1)/2 with it. The pitch is 2E or 4E
bytes rounded up to 64. With dense-first set, element k (k < D) is the dense
vector's element k and the pairs follow. Pair (i, j), i < j, is element
``P0 + i*F - i*(i+1)/2 + (j - i - 1)``, where P0 is D with dense-first and 0
without. Bytes from the end of the elements to the end of the pitch are
written as zero. Every byte of every output row is written exactly once, in
bursts of at most 16 beats that do not cross a 4 KB boundary.

Pinned hot-row cache
====================

The engine holds an on-chip copy of the rows that you pin, and a gather job
that sets ``flags[6]`` reads every lookup of a pinned row from that copy
instead of memory. The cache is managed by software alone. The engine never
allocates an entry on a miss and never evicts one. You pin rows with pin
jobs, release them with unpin jobs, and both kinds are posted to the same
descriptor ring as gather jobs.

Entries and data store
----------------------

The cache has ``HOT_SETS`` sets of ``HOT_WAYS`` ways. An entry holds the row
address bits 47:4, the table format, the dimension D and the first data-store
beat of its copy. The data store holds ``HOT_BEATS`` beats of 64 bytes. A
pinned row is kept as the beats that hold it in memory, from the beat that
holds its first byte, so the row keeps its byte offset within its first beat.
A row of S bytes (the row size of its format under Rows, scale and bias
included) at byte offset o of its beat takes ceil((o + S) / 64) beats and
occupies that number rounded up to even, so every row starts at an even beat.

The set of a row is computed from the 44 address bits A = ``addr[47:4]``.
With s = log2(``HOT_SETS``), set bit k is the XOR of every bit A[i] with
i mod s = k. For example, with 256 sets the set is the XOR of address bits
11:4, 19:12, 27:20, 35:28, 43:36 and 47:44 (the last slice zero-extended).

A row request hits when its job sets ``flags[6]`` and one valid entry of its
set has the request's address bits 47:4, table format and D. Row requests of
the dense vector, and row requests already poisoned (an index out of range
or from a failed read, a weight from a failed read, and every request of a
bag poisoned by its offsets), are never looked up. A lookup
that hits reads the row from the cache and issues no row burst. A row
request that misses is read from memory as described under Rows. The row
bursts of a gather job are therefore exactly the bursts of its rows that
miss, and a hit has the same result as a read of the row at the time it was
pinned.

A pinned row is a copy. When you change a pinned row in memory, gather jobs
keep reading the copy taken by the pin job until the row is unpinned.

Pin and unpin jobs
------------------

A descriptor with ``kind`` 1 (pin), 2 (unpin listed rows) or 3 (unpin all)
is a pin or unpin job. A pin or unpin-list job reads a list of ``batch``
entries of 16 bytes at ``table_addr``.

======  ======  ==================  ============================================
Offset  Size    Field               Meaning
======  ======  ==================  ============================================
0x00    8       ``addr``            row address, 16-byte aligned, below 2^48
0x08    1       ``format``          table format, 0 to 6
0x09    1       reserved            ignored
0x0A    2       ``dim``             D of the row, 16 to ``D_MAX`` in steps of 16
0x0C    4       reserved            ignored
======  ======  ==================  ============================================

A pin or unpin job is a barrier in the ring. Its descriptor is fetched like
any other and may be fetched while earlier gather jobs still run. The job
then waits until the completion entries of all earlier jobs are written, and
no later descriptor is fetched until its own completion entry is written. A
gather job therefore sees exactly the rows pinned by the jobs ahead of it in
the ring, and the cache never changes while a gather job is in flight. The
job counts as in flight from its descriptor fetch, and its start stamp is the
cycle of its descriptor read as for every job.

A pin or unpin-list job is rejected with ``DESC_INVALID`` when ``batch`` is
zero or ``table_addr`` is not 64-byte aligned or is at or above 2^48. An
unpin-all job is never rejected. A rejected pin or unpin job reads nothing
and changes nothing.

The list is read with control reads of at most 16 beats that do not cross a
4 KB boundary. The entries are taken in list order, and each one sees the
outcome of every entry before it. A pin job takes each entry as follows.

1. An entry whose address is not 16-byte aligned or not below 2^48, whose
   format is above 6, or whose ``dim`` is not a multiple of 16 in the range
   16 to ``D_MAX`` fails with ``DESC_INVALID``.
2. An entry whose set already holds a valid entry, or a way still being
   filled, with the same address, format and D is a duplicate. It changes
   nothing and counts as neither pinned nor failed.
3. The entry takes the lowest way of its set that is neither valid nor being
   filled, and needs room for its beats (the even count above) between the
   fill pointer and ``HOT_BEATS``. With no such way or no such room it fails
   with ``HOT_FULL``.
4. Otherwise its first data beat is the fill pointer, the fill pointer
   advances by its beats, and the row is read with control reads of at most
   16 beats that do not cross a 4 KB boundary. Several rows can be in flight.
5. Once every read of the row has returned its last beat, the entry becomes
   valid. If any of its beats returned SLVERR or DECERR, the entry fails with
   ``RD_ERR`` instead. Its beats stay used, and its way stays taken until the
   job completes and is free from then on. A later entry of the same job with
   the same address, format and D is therefore a duplicate, and the outcome
   of every entry does not depend on when the memory answers.

A list beat that returns SLVERR or DECERR fails every entry it holds with
``RD_ERR``, and those entries are not pinned. The job completes when every
entry has been taken and every row read has returned.

An unpin-list job clears every valid entry whose address, format and D equal
those of a list entry. A listed row that is not pinned is no error. Entries
fail with ``DESC_INVALID`` and list beats with ``RD_ERR`` as in a pin job.
The data-store beats of unpinned rows are not given back. An unpin-all job
clears every entry and sets the fill pointer to zero, so it is the only way
to reuse the data store, apart from a reset.

The completion entry of a pin or unpin job counts its failed entries in
``CQ_POISONED``, and sets an error bit for every code among them. Its first
error is the failed entry with the lowest list position, whose code is the
first error code and whose position (0 for the first entry) is the first
error sample. The first error feature is 0. A rejected job reports as
described under Descriptor checks. The end stamp of a pin or unpin job is no
earlier than its last read response, or its start stamp when it reads
nothing, and no later than the cycle its completion entry is written.

ECC and tag parity
------------------

Every 64 bits of a data-store beat (bytes 8k to 8k + 7 form codeword k) carry
8 check bits of the (72,64) SECDED code of the scratchpad. Beats that a row
occupies past its last beat are written as encoded zeros. A hit checks only
the codewords that hold the row's elements, each once. The scale and bias
bytes of an INT8 or INT4 row, and bytes of other rows in a shared beat, are
not checked. A single-bit error is corrected and counted in
``HOT_ECC_CORRECTED``. A double-bit error is counted in ``HOT_ECC_UNCORR``
and poisons the bag that reads the row with ``ECC_UE``, so its elements are
NaN and the bag counts in ``CQ_POISONED``.

The scale and bias of a pinned INT8 or INT4 row are kept as one codeword of
the same code (scale in bits 31:0, bias in bits 63:32), read on every hit of
the row. A single-bit error is corrected and counted. A double-bit error is
counted and poisons the row request with ``ECC_UE``, and the row is not read
from memory.

Every entry carries an even parity bit. A valid way whose entry fails the
parity check never hits, so its row is read from memory, and the lookup is
counted once in ``HOT_TAG_PARITY``. Pin and unpin jobs compare entries
without checking parity. The entry layout, for the injection below, is: bits
43:0 the address bits 47:4, 46:44 the format, 50:47 D / 16 - 1, 60:51 the
first data beat and 61 the parity bit, which makes the XOR of bits 61:0 zero.

``HOT_INJECT`` flips bits to test these checks. A write that sets ``ARM``
flips bit ``[6:0]``, and also bit ``[14:8]`` when ``TWO`` is set, of the next
item written of the target ``[19:18]``.

======  ================================================================
Target  Item flipped
======  ================================================================
0       codeword ``[22:20]`` of the next data-store beat written from read
        data of a pin job (beats written as encoded zeros are never flipped)
1       the next scale and bias codeword written
2       the next entry written by a pin job
3       reserved, nothing is flipped and ``ARM`` stays set
======  ================================================================

Bit positions 0 to 63 of a codeword are data and 64 to 71 are check bits. A
bit position beyond the item's width flips nothing. ``ARM`` clears when the
flip has been applied. Note that two flipped bits of an entry pass the parity
check, so the entry then holds a different row or first beat. A pin job with
several rows in flight writes their beats in the order the memory returns
them, so aim a data flip with a list of one row read in one burst, where it
lands in the row's first beat.

Counters
--------

``HOT_LOOKUPS`` counts the row requests looked up and ``HOT_HITS`` those that
hit. ``HOT_ENTRIES`` is the number of valid entries, and ``HOT_FILL`` the fill
pointer. The counters that a write clears saturate at all ones.

Backward scatter-add
====================

A backward job adds the gradients of a batch's pooled vectors into the rows
they were gathered from. You give it the gradient of every pooled vector
(``dY``) and, for every table, the same offset, index and weight lists as a
gather. Every lookup then contributes its share of its bag's gradient to its
row of an FP32 destination table. Lookups of the same row are summed on chip
first, so a row is read and written once per group (see Groups) however
often the batch looked it up.

A backward job is a barrier like a pin job. It starts only when the
completion entries of all earlier jobs are written, and no later descriptor
is fetched until its own completion entry is written. Its start and end
stamps follow the rules of a gather job.

Job
---

A backward job is a descriptor of kind 4 with the fields of a gather job,
read as follows.

==================  ============================================================
Field               Meaning in a backward job
==================  ============================================================
``batch``           samples B, 1 to 65,535
``tables``          tables T, 1 to ``F_MAX`` - 1
``flags[1:0]``      mode: 0 sum, 1 mean, 2 weighted sum
``flags[2]``        INT64 indices and offsets
``flags[5]``        ``dY`` is BF16, else FP32
``dim``             D, 16 to ``D_MAX`` in steps of 16
``dense_addr``      ``dY``, the gradient matrix
``table_addr``      table array of T entries, each describing a destination table
==================  ============================================================

``flags[3]``, ``flags[4]``, ``flags[6]`` and ``out_addr`` are ignored. A
table entry gives the destination table's base, row count, D, and its index,
offset and weight lists, as for a gather. Its ``format`` must be FP32. A
backward job is rejected with ``DESC_INVALID`` by the checks of a gather job
(``out_addr`` is not checked) and when a table's format is not FP32.

The gradient of feature t (1 to T) of sample s is the vector of D elements at
``dY + (s * T + t - 1) * pitch``, where the pitch is D times the element size
(4 bytes for FP32, 2 for BF16) rounded up to 64 bytes. Feature 0, the dense
vector, has no gradient. Destination rows are FP32 rows of D elements at
``base + index * 4D``, so every destination row is 64-byte aligned and takes
D/16 beats.

Contributions
-------------

The bags are taken table by table: all bags of table 1 in sample order, then
those of table 2, and so on up to table T. Each bag is taken in index-list
order. Offsets, indices and weights are read and checked as for a gather (see
Bags).

A non-empty bag of length L, with gradient ``g`` widened exactly to FP32
(a NaN becomes the canonical NaN), has the coefficient vector

==================  ============================================================
Mode                Coefficient of lookup i
==================  ============================================================
sum                 ``c = g``
mean                ``c = fp32(r * g)``, ``r = fp32(1/L)`` correctly rounded
weighted sum        ``c_i = fp32(w_i * g)``, ``w_i`` the lookup's weight
==================  ============================================================

and every lookup contributes its coefficient to its destination row. A
lookup contributes nothing when its index is out of range or came from a
failed read, when its weight came from a failed read, when its bag is
poisoned by its offsets, or when any beat of its bag's ``dY`` read returned
SLVERR or DECERR. An empty bag reads no ``dY`` and contributes nothing.

Groups
------

Contributions are summed in groups. A group holds entries, one per
destination row address, and each entry holds the sum ``a`` of its row's
contributions in the order they were taken: ``a = c`` for the first, then
``a = fp32(a + c)`` element by element. When a group is closed, its rows are
written back in the order their entries were opened. For every entry the
row ``G`` is read and ``fp32(G + a)`` is written back element by element,
once. A row that appears in several groups is therefore read and written
once per group, and the groups are applied in order.

The capacity of a group is set by three build parameters. A group has
``GRAD_SETS`` sets of ``GRAD_WAYS`` entries and ``GRAD_WORDS`` words, and an
entry of a row of D elements takes ceil(D/64) words. The set of a row is the
XOR of its address bits 47:6 folded into log2(``GRAD_SETS``) bits, slice by
slice from bit 6 (bit 6 + k goes to set bit k mod log2(``GRAD_SETS``)).

A contribution to row X is taken as follows.

1. If the group holds an entry of X, the contribution is added to it.
2. Otherwise a new entry is opened in the lowest way of X's set that holds
   no entry, if the words used by the group's entries plus ceil(D/64) do not
   exceed ``GRAD_WORDS``.
3. Otherwise the group is closed, and the contribution opens the first entry
   of the next group.

The last group is closed at the end of the job. A job whose lookups all
contribute nothing writes nothing. The result therefore depends on the build
parameters only where a group fills, and you can predict every group
boundary from the rules above.

Writes and reads
----------------

Every row write is one write of D/16 beats, split into two bursts where it
crosses a 4 KB boundary. The row writes of a job appear on the write port in
group order and, within a group, in entry order. The destination rows are
read with row bursts (ARID bit 6 clear) on either read port, and the
gradients with one read of pitch/64 beats per non-empty bag, also split at
4 KB. A read of a destination row is issued only after the B responses of
every earlier write of that row, so a row in two consecutive groups reads
the value of the first write. The order of reads is otherwise free, and
reads of the next group can be issued while the rows of the previous group
are still being written. Two destination rows of a job must either have the
same address or not overlap, and the result is undefined otherwise.

Errors
------

A bag that loses a contribution, or has poisoned offsets, counts once in
``CQ_POISONED`` and reports the lowest code among its causes (``OFFSET_ERR``,
``IDX_RANGE`` or ``RD_ERR``, the last also for a failed ``dY`` read) at its
sample and feature. The lookups of the bag that have no fault still
contribute.

A row that is not written counts once in ``CQ_POISONED`` and reports its
cause at the sample and feature of its entry's first contribution. A row is
not written when any beat of its read returned SLVERR or DECERR
(``RD_ERR``), or when an accumulator word of its entry had an uncorrectable
error (``ECC_UE``), whether found when the row was flushed or when a later
contribution was added to the word. With both causes it reports
``RD_ERR``. A write response other than OKAY sets ``WR_ERR`` and is
reported as the first error only when no other error occurred, at the
sample and feature of the row's first contribution.

The first error of a backward job is the one with the lowest sample, then
the lowest feature, then the lowest code, over bags and rows. The completion
entry holds the error bits, this first error and ``CQ_POISONED``, the
number of such bags plus the rows not written.

Accumulator ECC and injection
-----------------------------

Every 64 bits of an accumulator word (two FP32 elements) carry 8 check bits
of the (72,64) SECDED code of the scratchpad, so a word of 64 elements holds
32 codewords, codeword k holding elements 2k and 2k + 1. A new entry writes
whole words, with +0.0 in the elements at and above D. A single-bit error
is corrected and counted in ``GRAD_ECC_CORR``, and a double-bit error is
counted in ``GRAD_ECC_UNCORR`` and leaves the entry's row unwritten, as above.
The counters count every codeword read with an error.

A ``GRAD_INJECT`` write that sets ``ARM`` flips bit ``[6:0]``, and also bit
``[14:8]`` when ``TWO`` is set, of codeword ``[22:18]`` of the next
accumulator word written, whether by a new entry or by an addition. Bit
positions 0 to 63 are data and 64 to 71 check bits. ``ARM`` clears when the
flip has been applied.

Pinned rows
-----------

Every row a backward job writes is compared with the pinned hot-row cache.
When a valid entry holds the same address, format FP32 and the job's D, the
new row is also written into that entry's data-store beats, with fresh check
bits, and the entry stays pinned. A later gather that looks the row up
therefore reads the new row from the cache. A row that is not written is not
updated. After ``WR_ERR`` the row in memory and its pinned copy may differ,
so you should unpin it. Pinned rows of other formats or sizes at
overlapping addresses are not updated, and keeping them consistent is up to
software. ``HOT_UPDATED`` counts the rows updated.

Counters
--------

==================  ============================================================
Register            Counts
==================  ============================================================
``GRAD_CONTRIB``    lookups that contributed
``GRAD_MERGED``     contributions added into an existing entry
``GRAD_ROWS``       rows written
``GRAD_GROUPS``     groups closed with at least one entry
``GRAD_STALLS``     cycles the lookups waited for an accumulator word still
                    being added
``GRAD_HOLDS``      cycles a destination row read waited for a B response
==================  ============================================================

A write to a counter clears it, and the counters saturate at all ones.

Reset
-----

A reset in the middle of a backward job leaves every destination row of the
job either unchanged, written with its new value, or, for a row whose write
was in progress, undefined. The cache is empty after the reset, as after
every reset.

Numerics
========

All arithmetic is IEEE 754 binary32 with round-to-nearest-even. Subnormal
inputs and results are kept. Every NaN produced is the canonical quiet NaN,
0x7FC00000 in FP32 and 0x7FC0 in BF16.

==============================  ==================================================
Step                            Definition
==============================  ==================================================
FP16, BF16 to FP32              exact widening, NaN becomes canonical
FP8 E4M3, E5M2 to FP32          exact widening, NaN becomes canonical (see FP8
                                encodings)
INT8, INT4 dequantization       ``v = fp32(fp32(scale * q) + bias)``
weighted term                   ``t = fp32(w * v)``
pooling sum                     ``acc = t_0``, then ``acc = fp32(acc + t_i)`` for
                                i = 1 to L-1 in index-list order
mean                            ``fp32(acc * r)``, ``r = fp32(1/L)`` correctly rounded
empty bag                       +0.0 in every element, in every mode
poisoned bag                    canonical NaN in every element
pooled vector                   rounded to BF16
dense vector                    widened to FP32 and rounded to BF16 (so unchanged
                                when it is BF16)
product                         ``p_k = fp32(x_i[k] * x_j[k])`` of the BF16 vectors
dot product                     ``s_r = p_r``, then ``s_r = fp32(s_r + p_(r+4m))``
                                for m = 1 to D/4 - 1, r = 0 to 3; result
                                ``fp32(fp32(s_0 + s_1) + fp32(s_2 + s_3))``
output                          FP32, or BF16 by round-to-nearest-even
==============================  ==================================================

In sum and mean mode the term is the row itself (``t = v``). The dense
vector is a bag of one row in every mode, so it is neither weighted nor
divided. The order of every sum is fixed, so the output does not depend on
the order of memory responses or on any stall.

FP8 encodings
-------------

Both FP8 formats use the encodings of the OCP 8-bit floating point
specification. Bit 7 is the sign s, followed by the exponent field e and the
mantissa field m, and a set sign negates the value.

========================  ==================================  ==================================
Property                  E4M3                                E5M2
========================  ==================================  ==================================
e and m                   bits 6:3 and 2:0                    bits 6:2 and 1:0
exponent bias             7                                   15
normal value (e > 0)      (1 + m/8) x 2^(e - 7)               (1 + m/4) x 2^(e - 15)
subnormal value (e = 0)   m x 2^-9                            m x 2^-16
largest finite value      448 (0x7E)                          57344 (0x7B)
infinity                  none                                e = 31 and m = 0 (0x7C, 0xFC)
NaN                       e = 15 and m = 7 only (0x7F, 0xFF)  e = 31 and m > 0 (0x7D to 0x7F,
                                                              0xFD to 0xFF)
========================  ==================================  ==================================

Every FP8 value, subnormals included, is a normal FP32 number or zero, so
each element converts to FP32 exactly. A NaN element of either format
becomes the canonical NaN 0x7FC00000 whatever its sign and mantissa. An E5M2
infinity stays infinite with its sign, and a negative zero stays negative
zero. From there an FP8 element is pooled like an element of any other
format.

Errors
======

======  ==================  ==============================================  ========================
Code    Name                Cause                                           Effect
======  ==================  ==============================================  ========================
1       ``DESC_ERR``        descriptor or table array read failed           job rejected
2       ``DESC_INVALID``    descriptor or table entry failed a check        job rejected
                            pin or unpin list entry failed a check          entry not taken
3       ``OFFSET_ERR``      offsets negative, too large or decreasing       bag NaN, no rows
4       ``IDX_RANGE``       index out of range                              bag NaN
5       ``RD_ERR``          SLVERR or DECERR on an offset, index, weight    bag NaN
                            or row read
                            SLVERR or DECERR on a list or row read of a     entry not taken
                            pin or unpin job
                            SLVERR or DECERR on a ``dY`` or destination     no contribution, or row
                            row read of a backward job                      not written
6       ``ECC_UE``          double-bit error in the scratchpad              affected pairs NaN
                            double-bit error in the hot-row cache           bag NaN
                            double-bit error in a backward accumulator      row not written
7       ``WR_ERR``          write response other than OKAY                  data may be lost
8       ``HOT_FULL``        pin entry found no free way or no room in the   entry not pinned
                            cache's data store
======  ==================  ==============================================  ========================

A poisoned bag counts once in ``CQ_POISONED`` however many causes it has,
and it reports one error, the lowest code among its causes. The error bits of
a completion entry are the union of the codes reported by its bags, an
``ECC_UE`` and a ``WR_ERR``.
The first error of a job is the error of the lowest sample, then the lowest
feature, then the lowest code. ``WR_ERR`` is reported as the first error only
when no other error occurred in the job, and then at the sample whose row
received the first failing response. An ``ECC_UE`` is reported at the feature
whose word failed. Every error leaves the job running, except
the two descriptor errors.

An uncorrectable scratchpad word makes the elements it holds NaN, so every
pair that uses one of those elements is NaN.

Interaction timing
==================

The sequencer covers the feature pairs with tiles of N x N pairs, where N is
``ARRAY_N`` and nb = ceil(F/N). It visits the tiles (I, J) with I <= J row by
row: I from 0 to nb - 1 and, for each I, J from I to nb - 1. When F mod N
equals 1 the last tile (nb - 1, nb - 1) holds only one feature and is
skipped. The number of tiles is

    T(F) = nb (nb + 1) / 2, less one when F mod N = 1.

Each tile takes exactly D cycles, and tiles follow each other without a gap,
also from one sample to the next.

The interaction latency of a sample is the number of cycles from its last
pooled-vector write into the scratchpad to its last write into the output
buffer. It is

    L(F, D) = T(F) x D + ((F - 2) mod N) + K

where K is the sum of the fixed pipeline depths named in the
microarchitecture document, section Interaction latency. K is 42 for
N = 16, 34 for N = 8 and 28 for N = 2. A sample whose completing write is
accepted in cycle c has its last output-buffer write in cycle c + L(F, D). The latency does not
depend on data, on memory timing or on any backpressure. A sample starts only
when the previous sample has started, an output-buffer slot is free, and the
sequencer will have finished the previous sample when the start delay ends.
Until then its last pooled-vector write is held.

Simultaneous events
===================

Where two requests meet on one register or resource in one cycle, the
outcome is as follows.

==================================================  ==================================================
Requests in one cycle                               Outcome
==================================================  ==================================================
register read and register write                    the read returns the value before the write
completion entry written and ``CQ_POP``             the count is unchanged, and the next entry shows
                                                    from the following cycle
sticky status event and its write-one-to-clear      the event wins and the bit stays set
``ECC_INJECT`` write and the flip being applied     the write wins, so a new ``ARM`` is kept
``HOT_INJECT`` write and the flip being applied     the write wins, so a new ``ARM`` is kept
``GRAD_INJECT`` write and the flip being applied    the write wins, so a new ``ARM`` is kept
ECC counter increment and its clearing write        the clear wins
cache counter increment and its clearing write      the clear wins
gradient counter increment and its clearing write   the clear wins
control reads and row bursts on port 0              they alternate when both wait, and which goes
                                                    first after reset is free
==================================================  ==================================================

Ordering
========

Jobs complete in ring order. A pin, unpin or backward job is a barrier, so
it starts after every earlier job has completed and every later job starts
after it has completed. Within a gather job, output rows may be written in any
order, but every byte is written once. A backward job writes its rows in the
order given under Backward scatter-add, and reads a row only after the write
responses of its earlier writes. The completion entry of a job is
written only after the write responses of all its bursts and all bursts of
earlier jobs. Control reads and row reads can be outstanding at the same time
and their responses may arrive in any order.
