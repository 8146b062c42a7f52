==============
Output writer
==============

The output writer (``fsh_ow``) writes the output rows that the flatten unit
has finished to memory over the AXI4 write master, and it completes every
job, in ring order, once the write responses of all earlier bursts have
come back. It receives every job token from the command processor, rejected
jobs included, and keeps the job's output address and row size, so no other
unit is asked for them. In a backward job it writes the destination rows
that the gradient unit hands it instead (see Backward jobs).

Ports
=====

=========================  =====  ================  ============================================
Port                       Dir    Width             Description
=========================  =====  ================  ============================================
``clk``                    in     1
``rst_n``                  in     1                 asynchronous reset of the control state
``cmd_ow_job_valid``       in     1                 every job in ring order
``ow_cmd_job_ready``       out    1                 four-entry job queue not full
``cmd_ow_job``             in     ``job_t``
``flat_ow_sample_valid``   in     1                 finished sample
``ow_flat_sample_ready``   out    1                 from a flop
``flat_ow_sample``         in     ``osample_t``
``ow_flat_rd_valid``       out    1                 beat read, from a flop
``ow_flat_rd_slot``        out    1
``ow_flat_rd_beat``        out    ``OUT_BEAT_W``
``flat_ow_rd_valid``       in     1                 ``FLAT_RD_LAT`` cycles after the read
``flat_ow_rd_data``        in     512
``ow_flat_free_valid``     out    1                 pulse, the slot has been read out
``ow_flat_free_slot``      out    1
``grad_ow_beat_valid``     in     1                 row beat of a backward job
``ow_grad_beat_ready``     out    1                 from state, no input in its path
``grad_ow_beat``           in     ``gwbeat_t``      address, beats, sample and feature with ``first``
``grad_ow_end_valid``      in     1                 backward job status, after the last row
``ow_grad_end_ready``      out    1                 from state, no input in its path
``grad_ow_end``            in     ``gend_t``
``ow_grad_row_done``       out    1                 pulse, every B response of a row is in
``m_axi_wr_*``             both   -                 write master of the interface specification
``ow_cmd_end_valid``       out    1                 job end, no ready
``ow_cmd_end``             out    ``jend_t``
``cmd_ow_cycle``           in     ``STAMP_W``       cycle counter for the end stamp
``ow_cmd_stray``           out    1                 pulse, a B response was dropped
=========================  =====  ================  ============================================

Rows and bursts
===============

When a job reaches the head of the job queue, the writer computes the row
length E = F(F-1)/2, plus D with dense first, and the row size in beats,
ceil(E/16) for FP32 and ceil(E/32) for BF16. The pitch is that number of
beats times 64 bytes. A rejected job goes straight to the end queue.

Samples of a job arrive in order, so the row address starts at
``out_addr`` and grows by the pitch with every sample. The writer takes a
sample when the previous one has all its bursts, and then issues one burst
per cycle. Each burst is as long as possible: 16 beats, the rest of the
row, or the rest of the 4 KB page, whichever is shortest. A burst enters
three queues at once:

===================  =======  ================================================
Queue                Entries  Holds
===================  =======  ================================================
address              2        ``AWADDR`` and ``AWLEN`` for the AW channel
read commands        4        slot, first beat, length, format, last of row
response records     32       job slot and sample of each burst waiting for B
===================  =======  ================================================

A burst is issued only when all three have room. The response records are
freed by B responses, so at most 32 bursts wait for B. ``AWID`` is 0,
``AWSIZE`` is 64 bytes and ``AWBURST`` is INCR. The AW channel runs ahead of
the W channel or behind it, as the memory takes them.

Data
====

The read engine works through the read commands and reads one beat from the
flatten unit per cycle. The read response has no ready, so every read first
reserves a place in the 8-beat W buffer, and the place is given back when
the beat leaves on the W channel. Eight places cover the loop from the read
decision through ``FLAT_RD_LAT`` and the buffer to the W handshake, so FP32
rows stream one beat per cycle while ``WREADY`` is high. A BF16 beat is two
buffer lines and keeps the flatten unit's RAM for two cycles, so no read
follows a BF16 read directly and BF16 rows stream one beat every two cycles,
which is the same element rate. ``WSTRB`` is all ones and ``WLAST`` marks
the last beat of each burst. When the response for the last beat of a row
arrives, the writer frees the slot in the next cycle.

Write responses
===============

``BREADY`` follows the synchronized reset, so responses are taken from the
cycle in which the reset is released. A B response with ``BID`` 0 while a
burst waits is that burst's response, because bursts share ID 0 and
complete in order. It frees the oldest response record. A response other
than OKAY sets ``WR_ERR`` for the job and, the first time, records the
record's sample. Every response also stores ``cmd_ow_cycle`` as the job's
latest write stamp. A response with another ID, or with no burst waiting,
is dropped and ``ow_cmd_stray`` pulses in the next cycle.

Job ends
========

The end of a job enters the end queue after the job's last burst has been
issued (at once for a rejected job), together with the number of bursts
issued so far. The end leaves the queue when the count of accepted
responses has reached that number, so a job, including one without bursts,
ends only after the responses of all earlier bursts. Both counts are six
bits wide and are compared by the sign of their difference, because an end
can be passed by later responses while the ends ahead of it leave. In the
next cycle ``ow_cmd_end_valid`` is high with the job's status.

The writer keeps the status of each job slot and merges every sample's
status into it when it takes the sample.

==================  ==========================================================
Field               Value
==================  ==========================================================
``errs``            union of the samples' ``errs``, plus ``WR_ERR`` if any
                    response of the job failed. A rejected job has its
                    code's bit.
``first_err``       the ``first_err`` of the first sample with an error.
                    Without one, ``WR_ERR`` if a response failed, else 0. A
                    rejected job has its code.
``first_sample``    that sample, or the sample of the first failed response,
                    else 0
``first_feature``   that sample's ``first_feature``, else 0
``poisoned``        sum of the samples' ``poisoned`` counts
``end_stamp``       the job's latest write stamp, which is the cycle its last
                    response was accepted. For a job without bursts, the
                    cycle its end left the queue.
==================  ==========================================================

Backward jobs
=============

A job token with ``backward`` set, and not rejected, takes its rows from
the gradient unit. The first beat of a row carries its address (64-byte
aligned), its beat count (1 to 16), and the sample and feature that a
write error reports. The row is cut into bursts of at most 16 beats that do
not cross a 4 KB page, so a row gives one burst, or two when it crosses a
page. A burst enters the address queue and the response queue with the
beat that starts it, and every beat goes straight into the W buffer, so the
next row follows the previous one without a gap while ``WREADY`` is high.
The rows are taken only when no flatten read is queued or in flight, which
keeps the W buffer in order. ``fsh_ow_grad`` holds the row and burst
position.

The response record of a row's last burst is marked. When its B response
arrives, ``ow_grad_row_done`` pulses in the next cycle, whatever the
response. The pulses therefore come in row order, one per row, after every
response of the row. The gradient unit uses them to hold back a read of a
row whose write is still waiting.

The job status ``grad_ow_end`` is taken when no row is partly taken, and it
must not be offered beside a row beat. Its fields replace the job slot's
status, and the end then waits for the responses of every burst as for a
gather. A failed response sets ``WR_ERR``. It is the first error only when
``grad_ow_end`` reports none, and then it gives the sample and feature of
the first row whose response failed.

Verification
============

``make test-ow`` runs the writer against a behavioural flatten unit and a
write memory with two seeds. The flatten unit hands samples over in
alternating slots with random gaps, answers every read after
``FLAT_RD_LAT`` cycles with a pattern named by job, sample and beat, and
checks the read order, the BF16 read spacing and that a slot is freed only
after its last beat. The memory changes its behaviour every 600 cycles:
full speed, random AW and W stalls, B responses held back 200 to 400 cycles,
AW nearly stopped so that W runs ahead, and W nearly stopped. It answers in
order with random delays, fails 2% or 25% of the bursts with SLVERR, DECERR
or EXOKAY, and sends stray responses on unused IDs and on ID 0 with nothing
waiting.

The 56 jobs have random F, D, format, dense-first and batch, rows that
start just before a page end, and a rejected job among them every few jobs.
The testbench checks that every byte of every row is written exactly once
with the right data and nothing else is written, that no burst runs into
another row, that each row is written in the fewest legal bursts, that
every job end comes in order after all beats and responses of the job, its
status and its exact end stamp, and for a rejected job that the stamp lies
between the responses of earlier jobs and the end.

Every fourth job is a backward job of 1 to 80 rows of 1 to 16 beats (8 in a
third of them), some just before a page end, with a random status that
holds errors half the time. The gradient unit model offers the job's rows
as soon as the job token is taken, beat by beat with random gaps while W
stalls and back to back otherwise, and then the status. The testbench
checks the rows' data, bursts and end as above, that each row is answered
in the cycle after the response of its last burst and in row order, and
the merged status with ``WR_ERR`` at the failing row's sample and feature.
The run fails unless a backward row is split at a page, a row is answered
after a response held 200 cycles, ``WR_ERR`` is the first error of a
backward job, and a run of at least 128 back-to-back W beats lies within
backward jobs. The write-port checker
of the top level runs on the port, fed the real responses only. The run
fails unless it has seen 32 bursts waiting, a page split, W ahead of AW, a
stray, a write error, ``WR_ERR`` as the first error, a rejected job held
behind earlier responses and a run of at least 64 back-to-back W beats.

==================  ==========================================================
Checker             Assertions
==================  ==========================================================
``fsh_ow_chk``      quiet outputs in reset, job and sample held until taken,
                    samples of the current job in order, at most 32 bursts
                    waiting with a record each, W buffer places equal to
                    buffered and in-flight beats, room for every response, no
                    read after a BF16 read, read response latency, job ends
                    in job order, stray flag, row beats and status held
                    until taken, a row's first beat only between rows,
                    status never beside a beat, row bursts within 16
                    beats and a page, one W buffer source at a time, no
                    row answered before it was taken
``fsh_axi_wr_chk``  write-port rules of the interface specification,
                    instantiated by the testbench
==================  ==========================================================
