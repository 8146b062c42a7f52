===================
Command processor
===================

The command processor (``fsh_cmd``) is the unit that software talks to. It
holds the register file behind the AXI4-Lite slave, fetches job descriptors
from the ring, checks them, loads each job's table array into the index
fetch's table RAM and hands the job to the index fetch and the output writer.
When the output writer returns a job's end, the command processor writes the
job's completion entry and raises ``irq``. Pin and unpin jobs take a shorter
path: the command processor hands them to the hot-row cache (``fsh_hot``) once
every earlier job has completed, lends the cache's fill engine its control
read channel while the job runs, and writes the completion entry from the
cache's job end. A backward job waits in the same way, then loads its table
array and goes to the index fetch, the output writer and the gradient unit
(``fsh_grad``). The behaviour seen at the registers is specified in the
interface specification, sections Registers, Descriptor ring, Completion queue
and interrupt, Descriptor checks, Pinned hot-row cache and Backward
scatter-add. This section describes how the unit meets it.

The unit is built from three modules.

==================  ============================================================
Module              Contents
==================  ============================================================
``fsh_cmd``         job slots, job-end capture, completion queue, jobs in flight,
                    pin and unpin job sequence, control read channel select
``fsh_cmd_regs``    AXI4-Lite slave, register file, cycle counter, scratchpad,
                    cache and accumulator ECC controls, cache and gradient
                    unit counters
``fsh_cmd_fetch``   ring fetch, descriptor kind and checks, table array loader,
                    backward job hold, job token queues
==================  ============================================================

Job pipeline
============

A job passes through the following steps. Several jobs can be in different
steps at the same time, so the descriptor of the next job is fetched while
the previous job's table array loads.

#. The fetch launches a descriptor read when ``ENABLE`` is set, ``STOP`` is
   clear, ``RING_HEAD`` differs from ``RING_TAIL``, fewer than four jobs are in
   flight, the completion queue entries plus the jobs in flight are fewer
   than 16, no other descriptor read is outstanding and no pin, unpin or
   backward job is in flight. The job takes the next job slot in round-robin order, and
   ``RING_HEAD`` advances. From this cycle on the job counts as in flight.
#. The read leaves through a request register on ``cmd_issue_creq``. The
   issuer raises ``issue_cmd_ar_valid`` with the read's tag in the cycle
   after the unit's address is accepted on port 0. For a descriptor read,
   the unit then stores a copy of the cycle counter that is one cycle old as
   the slot's start stamp, which is the counter value in the cycle of the
   ``ARVALID`` and ``ARREADY`` handshake. Taking the stamp from this copy
   keeps the load on the counter small.
#. The descriptor beat is captured in a register and checked in the next
   cycle by the rules of its ``kind``. The checked fields go into a four-entry
   descriptor RAM indexed by job slot, and the tag (zero if the read failed)
   goes into the slot's flops. Each slot has its own entry, although only one
   descriptor read is outstanding at a time.
#. The table array loader takes the descriptors in ring order, one job at a
   time. A pin or unpin job waits at the loader until its completion entry
   is written (see below). A job that failed its descriptor check goes
   straight to its job token. Otherwise the loader waits for its table RAM
   half (see below),
   then issues the table array as bursts of at most 16 beats that never
   cross a 4 KB boundary.
#. Every table beat is checked and written to the table RAM half at index
   t - 1 in the cycle after it arrives, one entry per beat. The loader
   gathers the read and check errors of all beats of the job. The format
   check compares the whole byte, so codes 0 to 6 pass and 7 to 255 reject
   the job with ``DESC_INVALID``. The table RAM keeps the low three bits as
   ``fmt_e``.
#. When all T beats have arrived, the loader pushes the job token into the
   output writer queue and, for an accepted job, also into the index fetch
   queue, and for an accepted backward job into the gradient unit queue as
   well. These are flop FIFOs whose outputs drive ``cmd_ow_job``,
   ``cmd_idx_job`` and ``cmd_grad_job``.
#. The job end from the output writer (``ow_cmd_end``) is registered. In
   the next cycle the completion entry is formed from the job end, the
   slot's tag and the slot's start stamp, and is pushed into the completion
   queue. The job leaves flight in that cycle. The seven error bits and the
   3-bit first error code of a gather job are zero-extended to the eight
   bits and four bits of the entry.

The completion queue is a 16-entry flop FIFO of 226-bit entries. Its head
drives the ``CQ_*`` registers, its level drives ``CQ_COUNT``, and a
``CQ_POP`` write pops it. Because a job starts only with its entry reserved,
a job end always finds space, so neither ``ow_cmd_end`` nor ``hot_cmd_end``
needs a ready.

Job tokens of rejected jobs carry the job slot, ``rejected`` and ``err``.
Every other field is zero. The output writer returns the error in the job
end, so the completion entry of a rejected job is formed like any other.

Table RAM halves
----------------

The loader alternates between the two halves of the table RAM, one half per
accepted job. It claims half h only when ``idx_cmd_half_free[h]`` is set and
the half is not already its own. The half stays its own from the claim until
one cycle after the job token with that half has been taken by the index
fetch. The extra cycle gives the index fetch time to clear
``idx_cmd_half_free[h]``. The index fetch must therefore clear the flag no
later than two cycles after the job token handshake. A job rejected during
its table load gives its half back at once, and the next job uses the same
half.

Pin and unpin jobs
------------------

A descriptor of ``kind`` 1, 2 or 3 is a pin or unpin job. The fetch learns
the kind only when the descriptor arrives, so it keeps one descriptor read
outstanding at a time. Once a pin or unpin descriptor has arrived, no further
descriptor is launched until the job's completion entry is written. Such a
job loads nothing into the table RAM and sends no job token, so the index
fetch and the output writer never see it. A descriptor whose read failed is
a gather job rejected with ``DESC_ERR``, and a kind above 3 is a gather job
rejected with ``DESC_INVALID``.

When the loader reaches the job, it waits in its own state until the job is
the only one in flight, which means that the completion entries of all
earlier jobs are written. ``fsh_cmd`` then runs a short sequence.

==========  ===================================================================
State       Action
==========  ===================================================================
idle        waits for a pin or unpin job at the loader with one job in flight;
            a rejected job goes straight to end, a valid one to offer
offer       drives ``cmd_hot_job_valid`` until ``hot_cmd_job_ready``
run         the fill engine owns the control read channel; ends with
            ``hot_cmd_end_valid``
end         the completion entry is written, the loader moves on and the
            fetch may launch again
==========  ===================================================================

``cmd_hot_job`` carries the kind as ``hot_job_e`` (descriptor kind minus 1),
``count`` from ``batch`` and ``list_addr`` from ``table_addr``. The completion
entry of a job that ran takes its errors, first error code, first sample
(``first_entry``) and poisoned count (``failed``) from ``hot_cmd_end``, with
first feature 0, and its end stamp is the cycle of ``hot_cmd_end_valid``. A
rejected pin or unpin job writes ``DESC_INVALID`` at sample 0 and feature 0,
and its end stamp is the cycle in which it leaves the idle state. Both
start stamps are the descriptor read's, as for every job.

In the run state the issuer sees the fill engine's requests
(``hot_cmd_creq``) on ``cmd_issue_creq`` and the fill engine sees
``issue_cmd_creq_ready`` on ``cmd_hot_creq_ready``. The unit ignores
``issue_cmd_ar_valid`` and every ``rob_ctl_resp`` beat in that state, because
all 16 tags of ``CREQ_CMD`` belong to the fill engine. No read of the unit
can be outstanding at the hand-over, because every earlier job has completed
and the job's own descriptor has arrived, and the checker asserts it.

=========================  ===  ===============================================
Port                       Dir  Meaning
=========================  ===  ===============================================
``cmd_hot_job_valid``      out  pin or unpin job offered, only when it is the
                                only job in flight
``hot_cmd_job_ready``      in   fill engine takes the job
``cmd_hot_job``            out  ``hotjob_t``: kind, count, list address
``hot_cmd_end_valid``      in   job end, one cycle, only while a job runs
``hot_cmd_end``            in   ``hotend_t``: errors, first code, first entry,
                                failed entries
``hot_cmd_creq_valid``     in   fill engine control read, only while a job runs
``cmd_hot_creq_ready``     out  ``issue_cmd_creq_ready`` while a job runs, else 0
``hot_cmd_creq``           in   fill engine control read request
``hot_cmd_count``          in   cache counters in ``hot_cnt_e`` order
``cmd_hot_count_clear``    out  one-cycle clear pulse per clearable counter
``cmd_hot_inject_arm``     out  ``HOT_INJECT.ARM``
``cmd_hot_inject``         out  ``hot_inject_t`` from the other ``HOT_INJECT``
                                fields
``hot_cmd_inject_done``    in   the flip has been applied, clears ``ARM``
=========================  ===  ===============================================

Backward jobs
-------------

A descriptor of ``kind`` 4 is a backward job. It is checked by the gather
rules except that ``out_addr`` is not checked, and every table entry must
also have format code 0 (FP32). Like a pin or unpin descriptor, a backward
descriptor that has been read stops the fetch until its completion entry is
written. The fetch lifts this hold when a completion entry is written with
one job in flight, because that job can only be the backward job.

An accepted backward job waits at the loader, before it claims a table RAM
half, until it is the only job in flight. It then loads its table array and
sends its tokens exactly as a gather job does, so the wait also keeps its
table reads behind the completion entries of all earlier jobs. Its token
has ``backward`` set, and ``out_bf16``, ``dense_first``, ``hot_lookup`` and
``out_addr`` cleared, because a backward job ignores them. ``dense_addr`` is
the ``dY`` address and ``dense_bf16`` its format. The same token goes to the
index fetch, the output writer and the gradient unit. A backward job that
fails its checks sends only the rejected token to the output writer, and its
start and end stamps follow the gather rules.

=========================  ===  ===============================================
Port                       Dir  Meaning
=========================  ===  ===============================================
``cmd_grad_job_valid``     out  accepted backward job, from a two-entry FIFO
``grad_cmd_job_ready``     in   gradient unit takes the job
``cmd_grad_job``           out  ``job_t`` with ``backward`` set
``grad_cmd_count``         in   gradient unit counters in ``grad_cnt_e`` order
``cmd_grad_count_clear``   out  one-cycle clear pulse per counter
``cmd_grad_inject_arm``    out  ``GRAD_INJECT.ARM``
``cmd_grad_inject``        out  ``grad_inject_t`` from the other
                                ``GRAD_INJECT`` fields
``grad_cmd_inject_done``   in   the flip has been applied, clears ``ARM``
=========================  ===  ===============================================

Control reads
-------------

The unit uses the control read tag to tell its reads apart.

==========  ====================================================
Tag bits    Meaning
==========  ====================================================
[1:0]       job slot
[2]         0 descriptor read, 1 table array read
[3]         zero
==========  ====================================================

All bursts of one table array use the same tag. The unit relies on the AXI
rule that bursts with the same ID return in order, so the beat count gives
the table index. Beats whose requester is not ``CREQ_CMD`` are ignored, and so
are all beats while a pin or unpin job runs. A
beat that no read of the unit expects is ignored too (the reorder buffer
drops stray beats before they reach the unit, and the checker asserts that
none arrive).

Register file
=============

The AXI4-Lite slave accepts the write address and the write data separately
and holds each until both are present. The write takes effect in the cycle
in which both are present and the write response channel is free. A read
takes the register value in the cycle of its address handshake. A read and a
write accepted in the same cycle therefore see the value from before the
write. The counter clear pulses are decoded from the accepted write without
a register. They depend combinationally on the AXI4-Lite inputs, and a
counter read accepted in the next cycle returns zero. The slave handles one
read at a time, so it accepts a read address at most every second cycle. A
write whose address and data arrive together is accepted in every cycle
while ``s_axil_bready`` is high.

The ready outputs are low while ``rst_n`` is low and high from the first
cycle after reset, so an access presented in the cycle in which the
synchronized reset is released is accepted at the next edge.

``BUILD2`` returns the ``HOT_SETS``, ``HOT_WAYS`` and ``HOT_BEATS``
parameters of ``fsh_cmd``, which the top level sets to those of ``fsh_hot``.
The cache counter registers return ``hot_cmd_count`` as sampled at the read
address handshake, and the unit holds no copy of them. ``HOT_UPDATED`` is
the eighth cache counter (``HOT_CNT_UPDATED``), placed at 0x0D4 after the
gradient unit registers. ``BUILD3`` returns the ``GRAD_WORDS``,
``GRAD_SETS`` and ``GRAD_WAYS`` parameters of ``fsh_cmd``, which the top
level sets to those of ``fsh_grad``, and the ``GRAD_*`` counter registers
return ``grad_cmd_count`` in the same way.

The cycle counter is 64 bits, built from two 32-bit halves. The carry into
the upper half is prepared one cycle ahead, so both halves change at the
same edge and ``cmd_ow_cycle`` is never seen half-updated. A ``CYCLE_LO``
read latches the upper half at its address handshake.

Interpretations
===============

Where the interface specification leaves a choice, the unit behaves as
follows.

* A job counts as in flight, and ``RING_HEAD`` advances, when the descriptor
  read enters the request register. This is earlier than the address
  handshake on port 0, which sets the start stamp. ``IDLE`` is set exactly
  when no job is in flight.
* Because ``RING_HEAD`` moves before the descriptor has been read, you must
  keep a descriptor and its table array unchanged until the job's
  completion entry has been written.
* The whole table array is read even when an early entry fails its check.
  When a table array has both a failed read and an entry that fails its
  check, the job is rejected with ``DESC_ERR``, because the checked fields
  of a failed beat are meaningless.
* The ``RING_TAIL`` range check compares bits 15:0 after byte strobes are
  applied. Bits 31:16 are ignored.
* Descriptor reads go one at a time, because a pin or unpin descriptor must
  stop the next fetch and its kind is known only from its data. Every job
  therefore waits one descriptor read latency after the previous descriptor
  has arrived, which the four jobs in flight hide unless jobs are very short.
* ``list_addr`` of an unpin-all job is ``table_addr`` with bits 5:0 cleared
  and bits 63:48 dropped, because the fill engine ignores it.
* A rejected pin or unpin job waits for the earlier jobs like a valid one,
  so its completion entry follows theirs and nothing is fetched after it
  until that entry is written.
* A backward descriptor that fails its descriptor checks does not wait for
  the earlier jobs, because it loads nothing, but it still stops the fetch
  until its own completion entry is written. A descriptor whose read failed
  is a gather job rejected with ``DESC_ERR`` and does not stop the fetch.

Scratchpad ECC controls
-----------------------

``cmd_spad_inject_arm`` is a level that follows ``ECC_INJECT.ARM``, and
``cmd_spad_inject_two``, ``cmd_spad_inject_bit0`` and
``cmd_spad_inject_bit1`` follow the other fields. The scratchpad flips the
next codeword it writes while the level is high and pulses
``spad_cmd_inject_done`` in the cycle of the flip, which clears ``ARM`` at
the next edge. Writing ``ARM`` as zero disarms a pending injection. If the
scratchpad can only pulse later than the flip, it must ignore the level
until its pulse has been seen. A write to ``ECC_CORRECTED`` or
``ECC_UNCORRECTED`` produces a one-cycle pulse on ``cmd_spad_ecc_clear`` bit
0 or bit 1 in the cycle in which the write is accepted.

Cache counters and injection
----------------------------

A write to ``HOT_LOOKUPS``, ``HOT_HITS``, ``HOT_ECC_CORRECTED``,
``HOT_ECC_UNCORR`` or ``HOT_TAG_PARITY`` produces a one-cycle pulse on its bit
of ``cmd_hot_count_clear`` (the ``hot_cnt_e`` position) in the cycle in which
the write is accepted. Writes to
``HOT_ENTRIES`` and ``HOT_FILL`` are ignored. The cache clears the counter at
the pulse, and the clear wins over an increment in that cycle.

``cmd_hot_inject_arm`` and ``cmd_hot_inject`` follow the ``HOT_INJECT`` fields
in the same way as the scratchpad controls. The cache pulses
``hot_cmd_inject_done`` when it applies the flip, which clears ``ARM`` at the
next edge unless a ``HOT_INJECT`` write is accepted in the same cycle.
``HOT_UPDATED`` is cleared by a write like the other clearable counters.

Gradient unit counters and injection
------------------------------------

A write to any of the eight ``GRAD_*`` counter registers produces a
one-cycle pulse on its bit of ``cmd_grad_count_clear`` (the ``grad_cnt_e``
position) in the cycle in which the write is accepted.
``cmd_grad_inject_arm`` and ``cmd_grad_inject`` follow the
``GRAD_INJECT`` fields, and ``grad_cmd_inject_done`` clears ``ARM`` at the
next edge unless a ``GRAD_INJECT`` write is accepted in the same cycle.

Verification
============

The unit test (``make test-cmd``) builds a Verilator testbench for the
default build and for a small build (``NUM_RD_PORTS`` 1, ``IDS_PER_PORT`` 4,
``ARRAY_N`` 8, ``D_MAX`` 64, ``F_MAX`` 16, ``GRAD_WORDS`` 64, ``GRAD_SETS``
32) and runs each with seeds 1 and 2,
from random initial state and with the bound checkers of the unit, the FIFOs
and the RAM wrapper. The testbench drives the register slave, answers the
control reads from a memory model with random latency, interleaving, stalls,
read errors and beats of other requesters, and replaces the index fetch and
the output writer with stand-ins that stall at random, free table halves
late and return job ends in order after random delays. The control read
stand-in also accepts the addresses in order after random delays and
reports each handshake as the issuer does. Expected values come
from a model of the descriptor check rules and of the ring in the testbench.

A behavioural stand-in replaces the hot-row cache. It checks every job
handed over against the descriptor, checks that no other job is in flight
and that the previous job end is at least two cycles old, issues list reads
of random tags through the unit with random stalls, takes their beats from
the shared response bus, and returns a random job end after a random delay.
Its counters change at the clock edge and keep a history, so a register
read is compared with the value of its own cycle. A stand-in for the
gradient unit takes backward job tokens at random, checks each against the
descriptor and checks that no other job is in flight, and keeps its
counters in the same way. The output writer stand-in ends an accepted
backward job only after the index fetch and gradient unit stand-ins have
taken it, as the real units do.

The test covers the reset values and the read and write behaviour of every
register, a read and a write accepted in one cycle, an access in the first
cycle after reset, the doorbell range check, ring wrap, every descriptor and
table entry rule (table formats 0 to 6 drawn at random, and 7 and 255 as
faults) and a read error on the descriptor and on the first, a middle and
the last table beat, four jobs in flight, a full completion queue with jobs
in flight, ``STOP``, ``IDLE``, the configuration lock, ``irq``,
the cycle counter and its carry, the ECC registers and ``PROTO_ERR``. For the
hot-row cache it covers ``BUILD2``, every cache counter read and clear with
the clear pulse's cycle and the clear winning over an increment, every
``HOT_INJECT`` field with byte strobes and the ``ARM`` handshake including a
write in the cycle of the flip, pin, unpin and unpin-all jobs fetched while
slow gather jobs drain, their completion order, start and end stamps and
entry fields, no descriptor read while one is in flight, rejected pin and
unpin jobs (``batch`` zero, list address misaligned or at or above 2^48), an
unpin-all job with such fields that is not rejected, kinds 5 and 255,
``flags[7]`` and ``flags[6]`` with ``job_t.hot_lookup``, ``STOP`` before a
pin job is fetched and while an unpin job waits and runs, a reset with a pin
job running followed by an access in the first cycle and further pin jobs,
and a reset with reads, tokens and job ends outstanding, followed by 2,000
random jobs with random faults, one in ten of them pin or unpin jobs and
about one in fourteen backward jobs.

For backward jobs it covers ``BUILD3``, every ``GRAD_*`` counter read and
clear with the clear winning over an increment, every ``GRAD_INJECT`` field
with byte strobes and the ``ARM`` handshake including a write in the cycle
of the flip, backward jobs in the ring orders gather, backward, gather and
pin, backward, backward, unpin-all, backward behind slow gather jobs,
rejected backward jobs (a table of format 1 to 6, 7 or 255, ``batch`` zero,
mode 3, a table ``dim`` that differs, a read error on the last table beat),
and accepted backward jobs with a bad ``out_addr`` or with ``flags[3]``,
``flags[4]`` and ``flags[6]`` set. The testbench checks that no descriptor
is read while a backward job is in flight, that the table array of a
backward job is read only after every earlier job has ended, that the
tokens carry the descriptor fields, and that a backward job never asks for
cache lookups. The
carry into ``CYCLE_HI`` is reached by writing the lower counter half from the
testbench, because it would otherwise take 2^32 cycles.

For the two ECC counters, every clearable cache counter and every
``GRAD_*`` counter, the test accepts a clearing write in one cycle and a
read of the same register in the next. The read must return zero, and of
increments in those two cycles only the second may count. The checker of
the register file requires each clear pulse in the cycle in which a write to
its register is accepted and in no other.

The test does not reset the unit in the middle of an AXI4-Lite transfer, and
it does not check the exact cycle at which a ``CQ_POP`` write and a new job
end meet in the completion queue. It does not check the token fields that a
backward job ignores. The end stamp of a rejected pin or unpin
job is checked only against the range the specification gives. The stand-in
does not model the cache itself, so hits, list contents and the cache's own
counting are left to the cache's tests and the top-level test.
