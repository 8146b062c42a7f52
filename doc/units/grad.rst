====================
Gradient scatter-add
====================

The gradient unit (``fsh_grad``) runs backward jobs. It takes the bag tokens
and row requests that the index fetch sends for a backward job, reads each
bag's ``dY`` vector, sums the contributions of every lookup per destination
row in groups, and writes each group's rows back through the output writer.
It has two sides. The collect side (``fsh_grad_collect``) forms the
contributions and adds them into the accumulator halves. The flush side
reads a closed group back out, adds it into the destination rows and hands
the rows to the output writer, while the collect side fills the other half.

Collect side
============

The collect side is made of the following modules:

=======================  ======================================================
Module                   Contents
=======================  ======================================================
``fsh_grad_bag``         bag tokens, ``dY`` read requests, the ``dY`` landing
                         buffer and the bag errors of the job
``fsh_grad_lookup``      row pairing, tag stores of both halves, compare,
                         allocation, group close, entry list and row FIFO
``fsh_grad_issue``       word issue and the read-add-write hazard stall
``fsh_grad_coef``        64 FP32 multipliers that form the coefficient word
``fsh_grad_acc``         two accumulator halves with SECDED, the adder loop,
                         poison flags, ECC counts and injection
``fsh_grad_collect``     the five modules above
=======================  ======================================================

``fsh_grad_pkg`` holds the collect side's sizes, its stage numbers and its
internal record types.

``fsh_grad_coef`` and ``fsh_grad_acc`` take a parameter ``LANES`` (default
``GRAD_LANES``), which you can lower to an even count only to lay them out
at a reduced size. Such a build keeps lanes 0 to LANES/2 - 1 and 32 to
31 + LANES/2 of the word, as the pooling unit does, and its coefficient and
accumulator words are narrower by the same factor.

Every contribution moves one accumulator word a cycle. A row of D elements
takes ceil(D/64) words (``grad_row_words``), so a lookup takes that many
cycles, 2 at D = 128. The only stall of the collect side's own making is a
read of a word whose sum is still in the adder loop.

Ports
-----

The parameters are ``NUM_RD_PORTS`` (1 or 2), ``D_MAX`` (64, 128 or 256),
``GRAD_WORDS``, ``GRAD_SETS`` and ``GRAD_WAYS``.

======================  =====  ==================  ==========================================
Port                    Dir    Type                Description
======================  =====  ==================  ==========================================
``clk``, ``rst_n``      in     1                   clock, asynchronous reset of the control
                                                   state
``job_start``           in     1                   pulse, the job in ``job_q`` starts
``job_q``               in     ``job_t``           held for the whole job
``idx_grad_bag_*``      in     ``bag_t``           bag tokens, valid and ready
``idx_grad_row_*``      in     ``rowreq_t``        row requests, valid and ready
``dy_rd_*``             out    ``drd_t``           ``dY`` reads, valid and ready
``dy_beat_valid``       in     ``NUM_RD_PORTS``    a ``dY`` beat on each port
``dy_beat``             in     ``dbeat_t`` array   one per port
``close_valid``         out    1                   pulse, a group is closed
``close_half``          out    1                   its half
``close_entries``       out    ``GRAD_WORD_W+1``   its entry count
``close_last``          out    1                   the job's last group
``half_free``           in     2                   the half's flush is done
``list_rd_en``          in     1                   entry list read
``list_rd_half``        in     1
``list_rd_index``       in     ``GRAD_WORD_W``     entry in allocation order
``list_rd_entry``       out    ``grad_entry_t``    ``GRAD_LIST_RD_LAT`` (1) cycle later
``list_rd_poison``      out    1                   the entry's poison flag, as the entry
``acc_rd_en``           in     1                   accumulator word read
``acc_rd_half``         in     1
``acc_rd_word``         in     ``GRAD_WORD_W``
``acc_rd_data``         out    2048                corrected word, ``GRAD_ACC_RD_LAT`` (3)
                                                   cycles later
``acc_rd_ue``           out    1                   some codeword of the word was
                                                   uncorrectable
``bag_status``          out    ``gend_t``          bag errors of the job, valid from the
                                                   ``close_last`` pulse to the next job
``cnt_contrib``         out    1                   pulse per contribution
``cnt_merged``          out    1                   pulse per contribution into an entry
``cnt_stall``           out    1                   a cycle of the hazard stall
``cnt_corrected``       out    6                   codewords corrected, per cycle
``cnt_uncorrected``     out    6                   codewords uncorrectable, per cycle
``inject_arm``          in     1                   an armed injection
``inject``              in     ``grad_inject_t``
``inject_done``         out    1                   the injection was applied
======================  =====  ==================  ==========================================

Bag stage
---------

``fsh_grad_bag`` takes one bag token a cycle through a skid buffer. A bag
with rows takes a slot of the ``dY`` landing buffer before its read is
requested, and it waits at the input while all eight slots are taken. An
empty bag takes no slot, reads nothing and contributes nothing. A bag that
the token poisons (offset errors) takes a slot but reads nothing, so that
its rows, if any, are consumed in order. The job's last bag is the one with
``meta.last_sample`` set and ``feature`` equal to ``meta.last_feature``.

The read of bag (s, t) starts at ``dense_addr + (s * T + t - 1) * pitch``
and has ``grad_dy_beats`` beats. The address takes three registered steps
(s * T + t - 1, times the pitch in beats, plus ``dense_addr``) and then
enters an eight-entry FIFO to ``dy_rd``. The slots bound the requests in
flight, so the FIFO never fills. The read names the slot in ``tag`` (bit 8
clear) and its port is the slot number modulo ``NUM_RD_PORTS``, so the slots
alternate between the ports and each port's buffer has one write port.

Each port has four banks of 512 bits, one per beat position modulo 4, with
ceil(``D_MAX``/64) rows per slot. A beat lands at bank ``beat[1:0]``, row
``beat[3:2]`` of its slot, in any order. The slot counts its beats and keeps
any beat error. Once all beats have landed, the bag becomes the head bag
for the lookup, with ``RD_ERR`` if a beat failed. A slot is released when
the last word of the bag's last row has been read from the buffer.

The buffer holds eight vectors of up to 16 beats. At D = 128 with 32 lookups
a bag, one bag takes 64 cycles of the lookup, so seven reads in flight
cover 448 cycles of read latency.

Bag errors
----------

A bag counts once in ``bag_status.poisoned`` when its token is poisoned, its
``dY`` read failed, or any of its row requests is poisoned. It reports the
lowest code among these causes (``OFFSET_ERR``, ``IDX_RANGE``, ``RD_ERR``).
The first error of the job is the lowest (sample, feature, code) over all
its bags, found by comparison because the walk is table-major. An empty
poisoned bag is counted when its token is taken, and a bag with rows when
its last row is paired.

Lookup
------

The lookup takes one row request a cycle through its own three stages.

=====  ====================================================================
Stage  Step
=====  ====================================================================
0      pair the row with the head bag, fold the set from address bits 47:6,
       pick the scalar (the weight, the bag's ``recip`` or 1.0 by mode)
1      read the row's set from the tag RAMs of the collecting half
2      compare the ways, then add, allocate or close, write the tag RAM and
       the entry list, push the looked-up row to the row FIFO
=====  ====================================================================

A row waits in stage 0 until its bag is the head bag, which means the bag's
``dY`` vector has landed. Stage 0 counts the rows of the head bag against
its ``rows`` and, with the last row, reports the bag's lowest row error to
the bag stage. A row contributes unless it is poisoned or its bag is
poisoned or its ``dY`` read failed. A row that does not contribute opens no
entry and touches no group, but still passes to the word issue when it is
its bag's last row, to release the slot.

Every way has one 1R1W tag RAM of 2 x ``GRAD_SETS`` entries, the half in the
top address bit, holding the row address bits 47:6, the entry's first word
and its entry number. The valid flags are flops, ``GRAD_SETS`` x
``GRAD_WAYS`` per half. A way matches when its valid flag of the collecting
half is set and its address equals the row's. On a miss, the entry is
opened in the lowest way whose valid flag is clear, with its words at the
fill pointer, if the pointer plus ceil(D/64) does not exceed
``GRAD_WORDS``. The entry list (a 1R1W RAM of 2 x ``GRAD_WORDS`` entries of
``grad_entry_t``) gets the address, first word, sample and feature at the
entry number.

An allocation writes the tag RAM in the same cycle as the next row's read,
which returns the old way. The allocation is therefore kept in a forward
register until the next row has compared, and it replaces the RAM's way for
that row when half, set and way match.

Group close
-----------

When a contribution finds neither its row nor a free way, or the words do
not fit, the group is closed and the row opens entry 0, word 0, way 0 of the
other half. Before that the row waits in stage 2 until the other half is
free: its ``half_free`` is set, and, if it was closed before, ``half_free``
has fallen and risen again since its close was sent. In the cycle of the
switch, all valid flags of the new half and the poison flags of its entries
are cleared, the fill pointer is set past the row's words and the entry
count to 1.

A row that read the tag RAM before the switch holds the ways of the closed
half. It is compared again in stage 2 against the valid flags of the new
half, in which only the closing row's entry is valid, and that entry comes
from the forward register. The row therefore adds into or opens an entry of
the new half, never of the closed one, and needs neither a second read nor
a lost cycle.

The close pulse for the old half is sent once every contribution to that
half has written its last word. The lookup counts the looked-up rows of each
half that have not yet written their last word. At the end of the job, when
the last bag has been taken and paired, all stages, the row FIFO and the
adder loop are empty and no close is pending, the collecting half is closed
with ``close_last``. A job with no contribution sends this pulse with
``close_entries`` = 0. The close of the previous group and the last close
can come in consecutive cycles.

Word issue and the adder loop
-----------------------------

``fsh_grad_issue`` takes the looked-up rows from the row FIFO (4 rows) and
issues their words, one a cycle, word w at the entry's first word plus w.
Every word passes the same stages, counted from the issue cycle:

=====  ======================================================================
Stage  Step
=====  ======================================================================
0      hazard check, read the ``dY`` buffer row of word w
1      select and widen the word's 64 lanes (four FP32 beats or two BF16
       beats), register them with the scalar
2      64 FP32 multipliers; an addition reads the accumulator word
3      capture the accumulator word
4      decode the 32 codewords, register
5      64 FP32 adders: the coefficient plus the decoded word, or plus -0.0
       for a new entry; a double error sets the entry's poison flag
9      zero the lanes at and above D, encode, apply an armed injection,
       write the word
=====  ======================================================================

A new entry's word thus gets the coefficient exactly, and every codeword of
it is written, with +0.0 above D. The write in stage 9 is seen by a read in
stage 2 of a word issued eight or more cycles later. The issue therefore
holds an addition whose word was issued in the previous seven cycles
(``GRAD_HAZARD_STAGES``), and counts each such cycle on ``cnt_stall``. A
row that repeats back to back at D = 128 waits six cycles.

A double error found in stage 5 sets the entry's poison flag. The sum is
written back with fresh check bits, so the flag is the only record of the
error. The flags are flops, ``GRAD_WORDS`` per half, read with the entry
list.

Accumulator
-----------

Each half is a 1R1W RAM (``fsh_ram_1r1w``) of ``GRAD_WORDS`` words of 32
codewords of 72 bits, codeword k holding lanes 2k and 2k + 1 in its data
bits 0 to 63 and its check bits in 64 to 71. The collecting half's read port
serves the loop and the flushed half's read port serves the flush, and every
read passes the same capture and decode stages. ``acc_rd_data`` is the
corrected word of the half read three cycles earlier.

``cnt_corrected`` and ``cnt_uncorrected`` count the codewords with a single
and a double error over both halves' reads, one cycle after the decoded
word. Both halves can read 64 bad codewords in one cycle, one more than the
6-bit count carries, so the excess waits in a carry register and is counted
in the following cycles.

An armed injection flips bit ``bit0``, and ``bit1`` when ``two`` is set, of
codeword ``codeword`` of the next word written in stage 9, whether a new
entry's or a sum, and pulses ``inject_done``. Positions 72 and above flip
nothing.

Resources
---------

================================  ==============================================
Item                              Size
================================  ==============================================
``dY`` landing buffer             8 vectors of ceil(``D_MAX``/64) x 4 beats,
                                  4 banks per port (8 KB at ``D_MAX`` 256)
tag RAMs                          ``GRAD_WAYS`` x 2 x ``GRAD_SETS`` x 56 bits
entry list                        2 x ``GRAD_WORDS`` x 71 bits
accumulators                      2 x ``GRAD_WORDS`` x 2,304 bits
valid and poison flags            2 x (``GRAD_SETS`` x ``GRAD_WAYS`` +
                                  ``GRAD_WORDS``) flops
arithmetic                        64 FP32 multipliers, 64 FP32 adders, 32
                                  encoders, 64 decoders
================================  ==============================================

Verification
------------

``make test-grad-collect`` runs ``fsh_grad_collect`` alone, with its checker
``fsh_grad_collect_chk`` bound, against ``dv/unit/grad/grad_ref.py``, a NumPy
model of the coefficients, the group rule, the ECC state of every word and
the bag errors. The testbench plays the index fetch, the ``dY`` memory
(every beat returned after its own random delay of 4 to 84 cycles, so beats
land out of order on both ports, and a read ready low one cycle in ten) and
the flush. As the flush it lowers ``half_free`` after each close, waits up
to 40 cycles, reads every entry and every word of the group and compares
them with the model, then raises ``half_free``. At the end of each job it
compares ``bag_status`` and the totals of the count outputs.

=================  ===========================================================
Job                Contents
=================  ===========================================================
``repeats``        rows repeated back to back and three lookups apart, at
                   D = 128; the run fails unless some stall is counted
``full_set1`` to   two closes by a full set, each followed by a row of the
``full_set5``      closing group 1 to 5 rows later; the second close waits
                   for the flush of the first
``full_words``     closes by full words at D = ``D_MAX``, weighted mode
``errors``         empty and poisoned bags, a poisoned bag with a row,
                   poisoned rows, a failed ``dY`` beat, mean mode, BF16 ``dY``
``inject``         one and two flips into words added to again before the
                   flush and into words that are not
``empty``          no contribution at all
``dim16`` to       a few rows at every D up to ``D_MAX``, random mode and
``dim256``         ``dY`` format, so every partial last word is written whole
                   from random RAM contents and the ECC counts stay at zero
``random0`` to     random mode, D, ``dY`` format and tables, 70% of the rows
``random5``        from a few hot rows, shared tables, poisoned rows and
                   failed ``dY`` beats
=================  ===========================================================

The ``dY`` vectors hold random normal values and FP32 or BF16 specials
(zeros, subnormals, infinities, NaNs), and their padding is random. The
test runs two seeds on each of three builds, and on the tiny build a second
time with the RAM wrappers mapped to the ASAP7 macro models:

=========  ================  ===============  ===============  ================  =========
Build      ``GRAD_WORDS``    ``GRAD_SETS``    ``GRAD_WAYS``    ``NUM_RD_PORTS``  ``D_MAX``
=========  ================  ===============  ===============  ================  =========
tiny       16                4                2                2                 256
small      64                32               4                1                 64
default    128               64               4                2                 256
=========  ================  ===============  ===============  ================  =========

The checker asserts the handshakes of the bag, row and ``dY`` read ports;
that every ``dY`` beat lands in a slot waiting for it, on the slot's port and
inside its vector, and the read FIFO never overflows; that at most one way
matches, that no two valid entries of a half hold one address and that a
hit's way holds the row's address; that a contribution lands in exactly one
entry and a row that does not contribute opens none; that no contribution
goes into a half whose flush is not done; that no close is sent while a
write into its half is in flight; that no addition reads a word whose sum
is still in the loop; that the loop and the flush never read one half in
the same cycle; and that an injection is applied only when armed.

Flush engine
============

The flush engine (``fsh_grad_flush``) writes closed groups back. It walks
the entries of a closed half in allocation order, reads every destination
row, adds the entry's accumulator words to the row element by element and
hands the result to the output writer as one row write. Groups follow one
another without a pause: the reads of the next group are issued as soon as
the last read of the previous group has left, and only a read whose row
still has a write in flight is held back.

=========================  ======================================================
Module                     Contents
=========================  ======================================================
``fsh_grad_flush``         close queue, entry walk, read issue with the address
                           hold, slot information RAM, free halves, job status
``fsh_grad_wtab``          row slots with their addresses and live bits, the
                           address compare, the pending-write queue
``fsh_grad_land``          landing RAM and ring of each read port, beat
                           counters and read errors per slot
``fsh_grad_sum``           beat sequencer, 16 FP32 adders, ring of finished
                           beats, row verdicts, hand-over to the output writer
=========================  ======================================================

``fsh_grad_flush_pkg`` holds the slot and landing sizes and the entry and
row types shared by these modules.

Sizes
-----

==================  =====  ==============================================================
Resource            Size   Use
==================  =====  ==============================================================
row slots           128    a row from its read request to its last B response
landing ring        256    beats per read port, reserved before a read is requested
pending writes      64     rows handed to the output writer and waiting for ``ow_grad_row_done``
finished-beat ring  64     beats of summed rows waiting for hand-over
row queue           16     rows between the start of their sum and their hand-over
entry queue         4      entries read from the list and not yet compared
output queue        4      beats read from the ring for the output writer
==================  =====  ==============================================================

The landing ring hides a read latency of about 200 cycles at one beat a
cycle with one port and leaves room for out-of-order returns with two.

Entry walk
----------

A close (``close_valid``) enters a queue of two, which never fills because
the collect side has only two halves. The walker reads the list of the
oldest closed group one entry a cycle (``list_rd_en``), as long as the
entry queue has room for every entry in flight. It marks the group's last
entry, so the half can be freed once that entry's last word is read. A
close with ``close_entries`` zero reads nothing. The walk of a job ends with
the close that carries ``close_last``.

Read issue
----------

An entry passes three registers on its way to the issuer.

=====  ==========================================================================
Stage  Action
=====  ==========================================================================
A      address compared with every live slot
B      waits while the slot found in A is still live, then takes a slot and
       landing space and writes the slot information
R      holds the read request (``row_rd``) until the issuer accepts it
=====  ==========================================================================

Live slots always hold distinct addresses, so the compare finds at most one.
The read leaving B in the cycle that A's entry moves into B is not yet in the
table, so its address is compared with A's directly and, when equal, its new
slot becomes the one to wait for. A read of row X is therefore requested
only after every earlier read, sum and write of X has finished, which
covers a row in two consecutive groups. ``cnt_hold`` is high in every cycle
that B waits for a slot.

The read request is a ``drd_t`` as follows:

===========  ===================================================================
Field        Value
===========  ===================================================================
``port``     the next port after the previous read that has room for the row
``addr``     entry address bits 47:6, with bits 5:0 zero
``beats``    D/16
``tag``      bit 8 set, bits 6:0 the slot, bit 7 zero
``beat``     first landing beat of the row in the port's ring
===========  ===================================================================

Landing
-------

Each read port has a landing RAM of 256 beats (``fsh_ram_1r1w``). A row
lands on one port, contiguously from its first landing beat modulo 256, so
a 4 KB split needs no special case. Every beat is written at its landing
beat as it arrives, and a cycle later the slot's beat count goes down and
its error flag takes the beat's ``err``. A slot is complete when its count
reaches zero. Beats of one slot never arrive on two ports in one cycle.
A beat's landing space is freed when the sum reads it.

Row sum
-------

Slots are summed in allocation order. The sum takes the oldest slot once it
is complete, when the finished-beat ring has room for the whole row and the
row queue is not full, and then issues one beat a cycle. The next row can
start in the cycle after the last beat, so rows follow each other without a
gap.

=====  ==========================================================================
Cycle  Step for beat b of a row
=====  ==========================================================================
0      accumulator word ``word + b/4`` read when b mod 4 is zero
3      word and ``acc_rd_ue`` returned and registered, landing beat read
4      16 lanes of the landed beat and lanes 16(b mod 4) to 16(b mod 4) + 15 of
       the word enter the adders
8      ``fp32(G + a)`` written into the finished-beat ring
=====  ==========================================================================

The adders are ``fsh_fp32_add``, so a NaN result is the canonical NaN. Every
word of every entry is read exactly once, also for a row that will not be
written, so the collect side's ECC counters see each flushed word once. The
verdict of a row (any uncorrectable word) is complete at cycle 3 of its last
beat and goes into the verdict queue with the last beat. ``half_free`` of a
half is set again one cycle after the last word of the half's group has
returned.

Hand-over
---------

The oldest row is handed over once both its row-queue entry and its verdict
are present. A row whose read failed, whose entry is poisoned or that has an
uncorrectable word is dropped as a whole, before any of its beats leaves. It
is reported in the next cycle with ``RD_ERR`` (read failed, whether or not
its words were also bad) or ``ECC_UE``, and its slot is freed. Any other row
is read from the ring one beat a cycle into the output queue and appears on
``grad_ow_beat`` with its address, beat count, sample and feature on every
beat. Its slot enters the pending-write queue with its first beat, so the
first beat waits while 64 rows are pending. ``ow_grad_row_done`` frees the
oldest pending slot. ``cnt_rows`` is high when the output writer accepts a
first beat.

Slots are released in allocation order once they are no longer live, so a
slot index wraps only after every older row has finished.

Job status
----------

Row errors are kept as a ``gend_t``. Each dropped row sets its code's error
bit, counts once in ``poisoned`` and replaces the first error when its
(sample, feature, code) is lower. The collect side's ``bag_status`` is taken
with the last close. When the last group has been walked and every slot has
been summed and handed over, the two are merged and sent on
``grad_ow_end``:

=================  ======================================================
Field              Value
=================  ======================================================
``errs``           bag errors OR row errors
``first_err``      lowest (sample, feature, code) of the two first errors
``first_sample``   of that error
``first_feature``  of that error
``poisoned``       poisoned bags plus rows not written
=================  ======================================================

``job_done`` is high in the cycle the output writer accepts the status.
``WR_ERR`` is added by the output writer.

Ports to the collect side
-------------------------

=========================  ===========  =========================================================
Port                       Direction    Meaning
=========================  ===========  =========================================================
``close_valid``            in           one group closed, after its last accumulator write
``close_half``             in           half of that group
``close_entries``          in           entries of the group, zero only for a job with no
                                        contribution
``close_last``             in           the job's last group, ``bag_status`` valid
``half_free[1:0]``         out          half may collect. Cleared in the cycle after a close
                                        with entries, set after its last word is read, both
                                        set at reset and at ``job_start``
``list_rd_*``              out, in      entry list read, ``GRAD_LIST_RD_LAT`` (1) cycle
``acc_rd_*``               out, in      decoded word read, ``GRAD_ACC_RD_LAT`` (3) cycles
``bag_status``             in           bag errors of the job
=========================  ===========  =========================================================

Testbench
---------

``make test-grad-flush`` runs the flush engine against a behavioural
collect side, a read memory with out-of-order bursts and 4 KB splits, and
an output writer model that holds B responses for up to 600 cycles and
applies a row to memory only at its B response. It builds the two-port and
the one-port engine and runs seven jobs on each: repeated rows in
consecutive groups, distinct rows at 90 to 130 cycles read latency, row
errors at D = 80, one-beat rows, 16-beat rows with NaN, infinities and
subnormals, groups that start with the row that ended the group before, and
a job with no contribution. Expected rows come from the host's FP32
addition. The testbench checks the row order and values, that no row is
read before the B responses of its earlier writes, the job status and the
counters. In the distinct-row job it requires at most 4 idle cycles between
groups and at most 2% idle cycles from the second group on.

Unit top
========

``fsh_grad`` holds the job register, joins the collect side
(``fsh_grad_collect``) and the flush engine, and keeps the counters.

It accepts a job from the command processor while no job runs, registers it
and pulses ``job_start`` to both sides in the next cycle. It stays busy
until the output writer takes the flush engine's status. Each port's
direct beat goes to the collect side when tag bit 8 is clear (a ``dY``
vector) and to the flush engine when it is set (a destination row). Both
sides' read requests share ``grad_issue_rd`` through a skid buffer. A
row read goes first, except that a ``dY`` read offered to the skid in a
stalled cycle keeps its turn until the skid takes it, because the skid
needs a steady offer. Every beat
that the output writer accepts is copied to ``grad_hot_upd`` in the same
cycle.

Counters
--------

Every counter saturates at all ones. A clearing write in the cycle of an
increment leaves the counter at zero.

=====  ============================  =========================================
Index  Register                      Increment
=====  ============================  =========================================
0      ``GRAD_CONTRIB``              collect side, a contribution taken
1      ``GRAD_MERGED``               collect side, a contribution merged
2      ``GRAD_ROWS``                 first beat of a row accepted
3      ``GRAD_GROUPS``               close with at least one entry
4      ``GRAD_ECC_CORR``             collect side, codewords corrected
5      ``GRAD_ECC_UNCORR``           collect side, codewords uncorrectable
6      ``GRAD_STALLS``               collect side, lookup stage stalled
7      ``GRAD_HOLDS``                cycle a row read waits for a write
=====  ============================  =========================================

Ports
-----

``rob_grad_beat`` is an unpacked array of ``NUM_RD_PORTS`` structs, and the
counters are a packed array.

==========================  =========  ==================================================
Port                        Direction  Meaning
==========================  =========  ==================================================
``cmd_grad_job_*``          in, out    backward job token (``job_t``)
``idx_grad_bag_*``          in, out    bag tokens (``bag_t``), table-major
``idx_grad_row_*``          in, out    row requests (``rowreq_t``), destination rows
``grad_issue_rd_*``         out, in    direct reads (``drd_t``)
``rob_grad_beat_valid``     in         direct beat of each port, no backpressure
``rob_grad_beat``           in         the beats (``dbeat_t``)
``grad_ow_beat_*``          out, in    row write beats (``gwbeat_t``)
``grad_ow_end_*``           out, in    job status (``gend_t``) after the last row
``ow_grad_row_done``        in         every B response of the oldest row write arrived
``grad_hot_upd_valid``      out        accepted row beat, no backpressure
``grad_hot_upd``            out        copy of that beat
``grad_cmd_count``          out        the eight counters
``cmd_grad_count_clear``    in         clearing write of each counter
``cmd_grad_inject_arm``     in         injection armed
``cmd_grad_inject``         in         injection bits and codeword
``grad_cmd_inject_done``    out        injection applied
==========================  =========  ==================================================

The parameters are ``NUM_RD_PORTS``, ``D_MAX``, ``GRAD_WORDS``,
``GRAD_SETS`` and ``GRAD_WAYS``, all passed on to the collect side.
``fsh_grad_chk`` checks the unit's handshakes, that nothing moves outside a
backward job except the B responses of its last rows, and the counters.

Unit testbench
--------------

``make test-grad-unit`` runs the whole unit with a behavioural index fetch,
read memory and output writer, on a build of 16 words, 4 sets and 2 ways
with two read ports and on the default build with one. Its jobs are in sum
mode with FP32 gradients and draw their rows from small pools, so rows
merge within a group and come back in later groups. The testbench models
the group rule itself and checks every row write in order and value, the
read hold, the cache copy and the counters ``GRAD_CONTRIB``,
``GRAD_MERGED``, ``GRAD_ROWS``, ``GRAD_GROUPS`` and the ECC counters. It
does not exercise mean or weighted mode, BF16 gradients, errors or
injection.
