// Figures of the specification

package fsh_spec_pkg;

  // Interaction latency constant K for each array size, as the specification
  // gives it. An array size without a figure returns -1.
  function automatic int spec_latency_k(int array_n);
    case (array_n)
      16: return 42;
      8: return 34;
      2: return 28;
      default: return -1;
    endcase
  endfunction

endpackage
