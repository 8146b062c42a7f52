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
waiting row read always goes first, and the skid keeps a request that the
issuer has not taken steady when a row read arrives behind it. Every beat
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
backward job, that a half is closed only while free, and the counters.
