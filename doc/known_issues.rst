============
Known issues
============

This list holds every failing test, missed or unmeasured target, feature
not yet built and weakness found so far, one line each with its reason. A
release has none of the data-corruption or hang entries.

Targets and sign-off
====================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - ``make synth`` and ``make pnr`` do not exist yet
     - The full-size design has not been synthesized or timed. Every
       pipeline depth was set by estimate. Only the floating-point
       primitives were synthesized and placed alone (at least 1.0 ns of
       slack at the slow corner, without clock tree or routing).
   * - RAM wrappers have no ASAP7 macro mapping
     - ``fsh_ram_sp`` and ``fsh_ram_1r1w`` contain behavioural models only.
       Defining ``FSH_ASAP7_MACROS`` stops elaboration with an error.
   * - ``make coverage`` does not exist yet
     - Line, branch and cover-point coverage are not measured.
   * - The release-order proof is bounded
     - ``make formal`` proves in-order single release from the release window
       only to 18 cycles, at reduced table sizes, without the issuer, read
       ports and data store. The other four properties are proved by
       induction at a 2 by 2 array, D = 16 and F up to 6.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - ECC errors are not in the reference model
     - Which codeword is written next depends on pooling completion order,
       which the specification leaves free, so top-level tests do not
       inject scratchpad errors. The scratchpad unit test covers them.
   * - No top-level case for INT8 rows at D = 16 completing on both ports in
       one cycle
     - The reorder buffer test covers it (237 such cycles).
   * - The carry into ``CYCLE_HI`` is tested by forcing the low counter
     - A real carry takes 2^32 cycles.

Mutants
=======

``make mutants`` runs 29 rows of ``dv/mutants/table.tsv``. One row of the
first draw was removed because it does not build. Five rows survive their
test and are listed in ``dv/mutants/survivors.tsv``, two of them waived:

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Row
     - State
     - Reason
   * - m7
     - open
     - The reorder buffer takes one ID-table write of random content in the
       first cycle after reset when the issuer's write-valid flop resets to
       one. A test that sends a stray R beat on every ID right after reset
       would catch it and is not written yet.
   * - m24
     - open
     - Believed equivalent for every tested build (it only sizes a port
       whose width comes out the same). Not yet proved with eqy or mcy.
   * - m28
     - open
     - Believed equivalent (an extra load of a register that is read only
       with its valid pulse). Not yet proved with eqy or mcy.
   * - m9
     - waived
     - The order of the first tie after reset on port 0 is free in the
       specification.
   * - m15
     - waived
     - Lanes outside a piece never reach an output.

Performance and design weaknesses
=================================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - INT64 indices with short bags over many tables give about 0.6 row
       requests a cycle
     - Almost every bag needs a new index beat, and 16 index tags allow
       about 16 beats per read latency. Per-table read-ahead would fix it.
   * - Rows of one piece (FP32 up to D = 32, other formats up to D = 64)
       release at about 0.64 rows a cycle with 200 cycles of latency
     - The rate is bounded by 64 read IDs a port, not by the release
       window.
   * - BF16 output rows leave at one beat every two cycles
     - A BF16 beat needs two lines of the single-port output buffer, so the
       writer reads every other cycle. The element rate equals that of FP32
       rows. No target covers the write rate.
   * - The interaction array clocks every cycle
     - When idle it is fed zero operands, so idle cycles still cost dynamic
       power. No clock gating is built.
   * - Nothing in the issuer limits outstanding bursts per control ID
     - The reorder buffer counts up to seven per ID. The requesters stay
       below that (a table array needs at most five), and a checker
       assertion fires above it.
