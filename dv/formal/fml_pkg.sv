// Formal harness constants

package fml_pkg;

  import fsh_pkg::DIM_STEP;

  // Interaction latency constant K, always the specification's figure
  function automatic int fml_latency_k(int array_n);
    return fsh_spec_pkg::spec_latency_k(array_n);
  endfunction

  // Samples the interaction model keeps in flight
  function automatic int fml_entries(int array_n);
    return (fml_latency_k(array_n) + array_n) / DIM_STEP + 2 > 4 ? 8 : 4;
  endfunction

  // Longest sample time of a build, which sets the width of the cycle counts
  function automatic int fml_lat_max(int array_n, int d_max, int f_max);
    int groups;
    groups = (f_max + array_n - 1) / array_n;
    return groups * (groups + 1) / 2 * d_max + array_n + fml_latency_k(array_n);
  endfunction

  // Position of pair (i, j) of F features less j and the first pair position
  function automatic int fml_row_base(int i, int features);
    return i * features - i * (i + 1) / 2 - i - 1;
  endfunction

endpackage
