// Proof reset

module fml_reset (
    input logic clk,
    input logic rst_n
);

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic fml_first_q = 1'b1;

  always_ff @(posedge clk) fml_first_q <= 1'b0;

  always_comb begin
    assume (rst_n == !fml_first_q);
  end
`endif

endmodule
