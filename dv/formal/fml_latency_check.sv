// Latency constant check

module fml_latency_check
  import fsh_pkg::*;
  import fml_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N
) ();

  // Stop at elaboration when the specification has no K for this array or
  // the design's K differs from it, because every expected cycle rests on K
  if (fml_latency_k(ARRAY_N) < 0) begin : g_no_figure
    $fatal(1, "fml_latency_check: the specification gives no K for N = %0d", ARRAY_N);
  end else if (ia_latency_k(ARRAY_N) != fml_latency_k(ARRAY_N)) begin : g_differs
    $fatal(1, "fml_latency_check: design K %0d, specification K %0d for N = %0d",
           ia_latency_k(ARRAY_N), fml_latency_k(ARRAY_N), ARRAY_N);
  end

endmodule
