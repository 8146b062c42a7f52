// 1R1W RAM checker

module fsh_ram_1r1w_chk #(
    parameter int DEPTH = 256
) (
    input logic                                         clk,
    input logic                                         wr_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input logic                                         rd_en,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr
);

  default clocking cb @(posedge clk);
  endclocking

  // Skip the first edge. In simulation a reset synchronizer that starts at
  // zero gives its users no reset edge, so their flops hold random values
  // until this edge resets them.
  logic past_first_edge = 1'b0;

  always @(posedge clk) past_first_edge <= 1'b1;

  // Addresses inside the array
  a_wr_addr_range :
  assert property (past_first_edge && wr_en |-> int'(wr_addr) < DEPTH)
  else $error("fsh_ram_1r1w_chk: write address %0d out of range", wr_addr);

  a_rd_addr_range :
  assert property (past_first_edge && rd_en |-> int'(rd_addr) < DEPTH)
  else $error("fsh_ram_1r1w_chk: read address %0d out of range", rd_addr);

endmodule

bind fsh_ram_1r1w fsh_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_fsh_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
