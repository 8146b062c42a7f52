// Latency constant check

module fsh_spec_k_check
  import fsh_pkg::*;
  import fsh_spec_pkg::*;
#(
    parameter int    ARRAY_N = DEFAULT_ARRAY_N,
    parameter string NAME    = "fsh_spec_k_check"
) ();

  // Stop the build when the design's K is not the specification's, because
  // every expected latency rests on K
  if (spec_latency_k(ARRAY_N) < 0) begin : g_spec_k_missing
    $error("%s: no specification K for N = %0d, the design's K is %0d", NAME, ARRAY_N,
           ia_latency_k(ARRAY_N));
  end else if (ia_latency_k(ARRAY_N) != spec_latency_k(ARRAY_N)) begin : g_spec_k_differs
    $error("%s: the design's K is %0d for N = %0d, the specification's K is %0d", NAME,
           ia_latency_k(ARRAY_N), ARRAY_N, spec_latency_k(ARRAY_N));
  end

endmodule
