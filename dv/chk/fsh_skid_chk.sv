// Skid buffer checker

module fsh_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Skip the first edge, which can come before any reset edge in simulation
  // verilator lint_off PROCASSINIT
  bit edge_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) edge_seen <= 1'b1;

  // Quiet outputs during reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |-> !in_ready && !out_valid)
  else $error("fsh_skid_chk: ready or valid set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Upstream holds its offer
  a_in_hold :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data))
  else $error("fsh_skid_chk: input offer changed while stalled");

  // Output held until taken
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("fsh_skid_chk: output changed while stalled");

endmodule

bind fsh_skid fsh_skid_chk #(
    .WIDTH(WIDTH)
) u_fsh_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
