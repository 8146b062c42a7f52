============
Known issues
============

This list holds every failing test, missed target, feature not yet built
and weakness found so far, one line each with its reason. A release has
none of the data-corruption or hang entries.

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
   * - BF16 output rows leave at one beat every two cycles
     - A BF16 beat needs two lines of the single-port output buffer, so the
       writer reads every other cycle. The element rate equals that of FP32
       rows. No target covers the write rate.
   * - ECC errors are not in the reference model
     - Which codeword is written next depends on pooling completion order,
       which the specification leaves free, so top-level tests do not
       inject scratchpad errors. The scratchpad unit test covers them.
