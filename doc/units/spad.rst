=========================
Pooled-vector scratchpad
=========================

The scratchpad (``fsh_spad``) holds the pooled vectors of two samples. The
pooling unit writes one 64-element BF16 chunk per cycle into the slot of the
sample it is pooling, while the interaction array reads the other slot, one
group chunk of ``ARRAY_N`` features per cycle. Every 64 data bits carry 8
check bits of the (72,64) SECDED code of ``fsh_secded_enc``, so a single-bit
error is corrected on read and a double-bit error turns the affected lane
into NaN.

The scratchpad also holds the write that completes a sample until the
interaction array and the flatten unit can take the sample, and it counts
the samples that own a slot and the samples that are written for the
reorder buffer.

Organisation
============

Each slot is its own set of ``ARRAY_N`` single-port RAM banks
(``fsh_ram_sp``). Sample serial k uses slot k mod 2. A bank word holds
64/N BF16 elements, where N is ``ARRAY_N``, stored as 16/N codewords of 72
bits. Codeword j of a word holds elements 4j to 4j + 3 of the word in bits
0 to 63 and its check bits in bits 64 to 71.

A bank holds C = ceil(``D_MAX``/64) words per feature for ``F_MAX`` features.

The unit takes a parameter ``LANES`` (default ``POOL_LANES``), which you can
lower only to lay it out at a reduced size. Such a build keeps the first
LANES/N elements of every bank word, so its words are narrower by the same
factor, and it reads the other elements as zero. LANES must be a multiple of
4N, so that every kept codeword is whole.

=====  ===========  ==========  ========================
N      Word bits    Codewords   Banks per slot x depth
=====  ===========  ==========  ========================
16     72           1           16 x ``F_MAX`` C
8      144          2           8 x ``F_MAX`` C
2      576          8           2 x ``F_MAX`` C
=====  ===========  ==========  ========================

Every write fills whole words, so the banks need no write mask.

Bank mapping
------------

Chunk c (elements 64c to 64c + 63) of feature f is written in one cycle.
Its word w, which holds elements 64c + w x 64/N onwards, goes to bank
(f + w) mod N at address f x C + c. Consecutive features therefore start in
consecutive banks, and the N words of one chunk land in N different banks.

The interaction array reads group chunk k of the features g to g + N - 1,
where g is a multiple of N. Lane i of that read is word w = k mod N of
chunk c = k / N of feature g + i. It is held in bank (i + w) mod N at
address (g + i) x C + c, so every bank is read exactly once. For example,
with N = 16 the read of group chunk 17 of features 16 to 31 takes lane 0
(feature 16, elements 68 to 71) from bank 1 and lane 15 (feature 31) from
bank 0, both at word address f x C + 1.

Ports
=====

=================================  =====  ======================  ===================================
Port                               Dir    Width                   Description
=================================  =====  ======================  ===================================
``pool_spad_valid``                in     1                       pooled-vector chunk
``spad_pool_ready``                out    1
``pool_spad_vec``                  in     ``pvec_t``              element e at bits 16e to 16e + 15
``spad_rob_granted``               out    ``SERIAL_W``            samples granted a slot, modulo 8
``spad_rob_written``               out    ``SERIAL_W``            samples whose completing write was
                                                                  accepted, modulo 8
``spad_ia_start_valid``            out    1                       sample start, no ready
``spad_ia_start``                  out    ``sample_t``            meta and error summary
``ia_spad_start_ready``            in     1                       level, the sequencer can start
``flat_spad_slot_free``            in     1                       level, an output slot is free
``ia_spad_rd_valid``               in     1                       operand read, no ready
``ia_spad_rd_slot``                in     1
``ia_spad_rd_feature``             in     ``FEAT_W``              first feature, a multiple of N
``ia_spad_rd_chunk``               in     see below               group chunk k
``ia_spad_rd_mask``                in     N                       lanes to read
``spad_ia_rd_valid``               out    1                       ``SPAD_RD_LAT`` cycles after the read
``spad_ia_rd_data``                out    1024                    element e of lane i at bits
                                                                  16(i x 64/N + e) onwards
``spad_ia_rd_ue``                  out    N                       lane replaced by NaN
``ia_spad_release``                in     1                       the array is done with a slot
``ia_spad_release_slot``           in     1
``cmd_spad_inject_arm``            in     1                       ``ECC_INJECT.ARM``
``cmd_spad_inject_two``            in     1                       ``ECC_INJECT.TWO``
``cmd_spad_inject_bit0``           in     7                       first bit position
``cmd_spad_inject_bit1``           in     7                       second bit position
``spad_cmd_inject_done``           out    1                       pulse, clears ``ARM``
``spad_cmd_ecc_corrected``         out    32                      ``ECC_CORRECTED``
``spad_cmd_ecc_uncorrected``       out    32                      ``ECC_UNCORRECTED``
``cmd_spad_ecc_clear``             in     2                       pulses, bit 0 corrected, bit 1
                                                                  uncorrected
=================================  =====  ======================  ===================================

``ia_spad_rd_chunk`` is ceil(log2(ceil(``D_MAX`` x N / 64))) bits wide, and
at least one bit.

Write path
==========

A chunk is accepted in the cycle ``pool_spad_valid`` and ``spad_pool_ready``
are both high. In that cycle its words are rotated onto the banks and
registered together with the bank address. In the next cycle every word is
encoded and written into all N banks of the slot at once. A write of one
slot never stalls a read of the other. The write select and bank address
are registered once for every bank of every slot, so each flop drives the
pins of one bank's macros only and the select is a flop output.

Every write is accepted at once except the completing write of a sample,
which is described under the start gate. Chunks of one vector must arrive in
order, with ``last_chunk`` on the last, and every feature below F must be
written exactly once per sample. Vectors of different features may
interleave and may complete in any order. Elements at or above D in a
partial last chunk are stored as they arrive and never checked.

Read pipeline
=============

The array presents a read in one cycle, with no ready, and the response
appears exactly ``SPAD_RD_LAT`` = 4 cycles later. ``SPAD_RD_LAT`` is set in
``fsh_pkg``.

=====  ===========================================================
Cycle  Step
=====  ===========================================================
0      bank addresses computed from the request, RAM read
1      slot select, banks rotated into lanes, registered
2      SECDED decode of every codeword, registered
3      NaN and zero substitution, registered into the output
4      ``spad_ia_rd_valid``, ``spad_ia_rd_data``, ``spad_ia_rd_ue``
=====  ===========================================================

Only the banks of lanes in ``ia_spad_rd_mask`` are enabled. An unread lane
returns zero, has ``spad_ia_rd_ue`` clear and is never counted, so features
at or above the sample's F, and stale or uninitialised words, raise no
error. A lane with a double-bit error in any of its codewords returns
0x7FC0 in every element and sets its ``spad_ia_rd_ue`` bit. A single-bit
error is corrected in the data.

The array must read only a slot whose sample has started and must not read
it earlier than two cycles after the start token. The completing chunk
reaches the RAM one cycle after it is accepted, and a read in the cycle
after the start token would find the slot's banks busy with that write. The
sequencer's first read comes two cycles after the token.

Start gate
==========

The scratchpad counts, for each slot, the vectors whose last chunk has been
written and keeps a flag that is set when the next last chunk completes the
sample. The ready is therefore

    ``spad_pool_ready`` = not (``last_chunk`` and flag of the slot) or
    (``ia_spad_start_ready`` and ``flat_spad_slot_free``)

which is a few gates deep on flops and on the incoming vector's fields,
because the pooling unit turns it into its pipeline enable. The ready is low
during reset.

``spad_ia_start_valid`` is asserted in exactly the cycle the completing
write is accepted. ``spad_ia_start`` carries the vector's ``meta`` and the
sample's error summary, including the completing write.

=====================  ========================================================
Field                  Value
=====================  ========================================================
``errs``               bit k - 1 for every code k carried by a written chunk
``first_err``          code of the lowest feature with an error, lowest code at
                       that feature, ``ERR_NONE`` without errors
``first_feature``      that feature, 0 without errors
``poisoned``           vectors with ``poison`` set on any of their chunks,
                       counted once on the last chunk
=====================  ========================================================

A vector can be poisoned on a chunk before its last, for example when a
pinned row of the hot-row cache has a double error in a codeword of that
chunk, and its earlier chunks may already be written. The scratchpad
therefore keeps a poison flag for every feature of each slot (2 x ``F_MAX``
flops). A poisoned chunk that is not the vector's last sets the flag, and
the last chunk counts the vector when it or the flag is poisoned and clears
the flag. The flags are all clear again when the sample starts. The chunks written before the poison
keep their finite values in the banks. No output shows them, because every
pair that reads a vector also reads its NaN chunk and is NaN.

Slot counters
-------------

``spad_rob_granted`` is 2 after reset and increases by one for every
``ia_spad_release``, which hands the released slot to the sample two serials
on. ``spad_rob_written`` is 0 after reset and increases by one for every
accepted completing write. Both are registered, so they change in the cycle
after the event. Releases must come in start order.

ECC counters
============

``spad_cmd_ecc_corrected`` and ``spad_cmd_ecc_uncorrected`` count the
codewords of read lanes with a single-bit and with a double-bit error. A
word read by several tiles counts once per read, and with N = 2 one lane can
add up to eight. The counters saturate at 0xFFFFFFFF. A ``cmd_spad_ecc_clear``
pulse sets the counter to zero and wins over a count in the same cycle. A
count reaches the counter five cycles after its read request.

ECC injection
=============

While ``cmd_spad_inject_arm`` is high, the next accepted chunk takes the
flip. Bit ``cmd_spad_inject_bit0`` of codeword 0 of word 0 of that chunk is
inverted, which is the codeword that holds elements 0 to 3. When
``cmd_spad_inject_two`` is set, bit ``cmd_spad_inject_bit1`` is inverted as
well. Positions 0 to 63 are data bits and 64 to 71 check bits. A position
above 71 flips nothing, and two equal positions flip one bit.

``spad_cmd_inject_done`` is a pulse in the cycle the chunk is accepted, so
the command processor clears ``ARM`` before the next chunk can be accepted.
The flipped codeword is written one cycle later, with the chunk.

Verification
============

The bound checker ``fsh_spad_chk`` asserts that pooling writes only a slot
its sample owns and never the slot being read, that a read targets only a
started slot and never meets a write in the same slot, that chunks of a
vector arrive in order and each vector once, that samples start only through
the open gate, that no poison flag other than the completing vector's is set
when a sample starts, that releases follow start order, and that the counters
only grow or clear.

The unit test (``make test-spad``) runs four builds side by side:
N = 16 with ``D_MAX`` = 256 and ``F_MAX`` = 64, N = 8 with ``D_MAX`` = 192
and ``F_MAX`` = 20, N = 2 with ``D_MAX`` = 80 and ``F_MAX`` = 18, and the
layout build, N = 2 with ``D_MAX`` = 256, ``F_MAX`` = 64 and ``LANES`` = 32,
whose elements that are not kept must read as zero. Its
reference model keeps the BF16 values written and the injected flips of
every sample. The testbench writes the features of each sample in random
order with random stalls and partial chunks, and it moves the gate levels
through phases. Half of the poisoned vectors with more than one chunk carry
``poison`` and their error code on a random set of chunks only, and the run
fails unless some of them have a clean last chunk. The reads follow the
array's pattern with random lane masks. Responses, ready, start tokens,
both slot counters, the injection pulse and the ECC counters are checked
against the model. The first two samples have
F = 2 and F = 17 and start from random RAM contents, and the counters must
stay at zero through them. The counters are then preset close to the top
so that both saturate before they are cleared.
