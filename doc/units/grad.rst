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
                                  4 banks per port (16 KB at ``D_MAX`` 256)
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
