===================
Command processor
===================

The command processor (``fsh_cmd``) is the unit that software talks to. It
holds the register file behind the AXI4-Lite slave, fetches job descriptors
from the ring, checks them, loads each job's table array into the index
fetch's table RAM and hands the job to the index fetch and the output writer.
When the output writer returns a job's end, the command processor writes the
job's completion entry and raises ``irq``. The behaviour seen at the registers
is specified in the interface specification, sections Registers, Descriptor
ring, Completion queue and interrupt, and Descriptor checks. This section
describes how the unit meets it.

The unit is built from three modules.

==================  ============================================================
Module              Contents
==================  ============================================================
``fsh_cmd``         job slots, job-end capture, completion queue, jobs in flight
``fsh_cmd_regs``    AXI4-Lite slave, register file, cycle counter, ECC controls
``fsh_cmd_fetch``   ring fetch, descriptor and table checks, table array loader,
                    job token queues
==================  ============================================================

Job pipeline
============

A job passes through the following steps. Several jobs can be in different
steps at the same time, so the descriptor of the next job is fetched while
the previous job's table array loads.

#. The fetch launches a descriptor read when ``ENABLE`` is set, ``STOP`` is
   clear, ``RING_HEAD`` differs from ``RING_TAIL``, fewer than four jobs are in
   flight, and the completion queue entries plus the jobs in flight are fewer
   than 16. The job takes the next job slot in round-robin order, and
   ``RING_HEAD`` advances. From this cycle on the job counts as in flight.
#. The read leaves through a request register on ``cmd_issue_creq``. The
   issuer raises ``issue_cmd_ar_valid`` with the read's tag in the cycle
   after the unit's address is accepted on port 0. For a descriptor read,
   the unit then stores a copy of the cycle counter that is one cycle old as
   the slot's start stamp, which is the counter value in the cycle of the
   ``ARVALID`` and ``ARREADY`` handshake. Taking the stamp from this copy
   keeps the load on the counter small.
#. The descriptor beat is captured in a register and checked in the next
   cycle. The checked fields go into a four-entry descriptor RAM indexed by
   job slot, and the tag (zero if the read failed) goes into the slot's
   flops. Descriptors can return in any order, so each slot has its own
   entry.
#. The table array loader takes the descriptors in ring order, one job at a
   time. A job that failed its descriptor check goes straight to its job
   token. Otherwise the loader waits for its table RAM half (see below),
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
   queue. Both are flop FIFOs whose outputs drive ``cmd_ow_job`` and
   ``cmd_idx_job``.
#. The job end from the output writer (``ow_cmd_end``) is registered. In
   the next cycle the completion entry is formed from the job end, the
   slot's tag and the slot's start stamp, and is pushed into the completion
   queue. The job leaves flight in that cycle.

The completion queue is a 16-entry flop FIFO of 224-bit entries. Its head
drives the ``CQ_*`` registers, its level drives ``CQ_COUNT``, and a
``CQ_POP`` write pops it. Because a job starts only with its entry reserved,
a job end always finds space, so ``ow_cmd_end`` needs no ready.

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
the table index. Beats whose requester is not ``CREQ_CMD`` are ignored. A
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
write. The slave handles one write and one read at a time, so it accepts a
new address at most every second cycle on each channel.

The ready outputs are low while ``rst_n`` is low and high from the first
cycle after reset, so an access presented in the cycle in which the
synchronized reset is released is accepted at the next edge.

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
* A write to ``CQ_POP``, ``ECC_CORRECTED`` or ``ECC_UNCORRECTED`` acts
  whatever its data and byte strobes.
* When a sticky status bit is set by an event and cleared by a write in the
  same cycle, the event wins. When ``spad_cmd_inject_done`` arrives in the
  cycle of an ``ECC_INJECT`` write, the write wins.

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
0 or bit 1 in the cycle after the write is accepted.

Verification
============

The unit test (``make test-cmd``) builds a Verilator testbench for the
default build and for a small build (``NUM_RD_PORTS`` 1, ``IDS_PER_PORT`` 4,
``ARRAY_N`` 8, ``D_MAX`` 64, ``F_MAX`` 16) and runs each with seeds 1 and 2,
from random initial state and with the bound checkers of the unit, the FIFOs
and the RAM wrapper. The testbench drives the register slave, answers the
control reads from a memory model with random latency, interleaving, stalls,
read errors and beats of other requesters, and replaces the index fetch and
the output writer with stand-ins that stall at random, free table halves
late and return job ends in order after random delays. The control read
stand-in also accepts the addresses in order after random delays and
reports each handshake as the issuer does. Expected values come
from a model of the descriptor check rules and of the ring in the testbench.

The test covers the reset values and the read and write behaviour of every
register, a read and a write accepted in one cycle, an access in the first
cycle after reset, the doorbell range check, ring wrap, every descriptor and
table entry rule (table formats 0 to 6 drawn at random, and 7 and 255 as
faults) and a read error on the descriptor and on the first, a middle and
the last table beat, four jobs in flight, a full completion queue with jobs
in flight, ``STOP``, ``IDLE``, the configuration lock, ``irq``,
the cycle counter and its carry, the ECC registers, ``PROTO_ERR``, and a
reset with reads, tokens and job ends outstanding, followed by 2,000 random
jobs with random faults. The carry into ``CYCLE_HI`` is reached by writing
the lower counter half from the testbench, because it would otherwise take
2^32 cycles.

The test does not reset the unit in the middle of an AXI4-Lite transfer, and
it does not check the exact cycle at which a ``CQ_POP`` write and a new job
end meet in the completion queue.
