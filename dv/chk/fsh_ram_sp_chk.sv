// Single-port RAM checker

module fsh_ram_sp_chk #(
    parameter int DEPTH = 256
) (
    input logic                                         clk,
    input logic                                         en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr
);

  default clocking cb @(posedge clk);
  endclocking

  // Skip the first edge. In simulation a reset synchronizer that starts at
  // zero gives its users no reset edge, so their flops hold random values
  // until this edge resets them.
  logic past_first_edge = 1'b0;

  always @(posedge clk) past_first_edge <= 1'b1;

  // Address inside the array
  a_addr_range :
  assert property (past_first_edge && en |-> int'(addr) < DEPTH)
  else $error("fsh_ram_sp_chk: address %0d out of range", addr);

endmodule

bind fsh_ram_sp fsh_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_fsh_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
