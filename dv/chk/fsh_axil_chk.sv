// AXI4-Lite register port checker

module fsh_axil_chk
  import fsh_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     irq,
    input logic                     awvalid,
    input logic                     awready,
    input logic [  AXIL_ADDR_W-1:0] awaddr,
    input logic                     wvalid,
    input logic                     wready,
    input logic [  AXIL_DATA_W-1:0] wdata,
    input logic [AXIL_DATA_W/8-1:0] wstrb,
    input logic                     bvalid,
    input logic                     bready,
    input logic [              1:0] bresp,
    input logic                     arvalid,
    input logic                     arready,
    input logic [  AXIL_ADDR_W-1:0] araddr,
    input logic                     rvalid,
    input logic                     rready,
    input logic [  AXIL_DATA_W-1:0] rdata,
    input logic [              1:0] rresp
);

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // Model the two-flop reset synchronizer of the engine
  logic out_of_reset;

  fsh_rst_sync_model u_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Quiet in reset
  a_reset_quiet :
  assert property (disable iff (1'b0)
    edge_seen && !out_of_reset |-> !awready && !wready && !arready && !bvalid && !rvalid && !irq)
  else $error("fsh_axil_chk: ready, valid or irq high in reset");

  // Requests held until taken
  a_aw_hold :
  assert property (awvalid && !awready |=> awvalid && $stable(awaddr))
  else $error("fsh_axil_chk: AW changed while stalled");

  a_w_hold :
  assert property (wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb))
  else $error("fsh_axil_chk: W changed while stalled");

  a_ar_hold :
  assert property (arvalid && !arready |=> arvalid && $stable(araddr))
  else $error("fsh_axil_chk: AR changed while stalled");

  // Responses held until taken, always OKAY
  a_b_hold :
  assert property (bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("fsh_axil_chk: B changed while stalled");

  a_r_hold :
  assert property (rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
  else $error("fsh_axil_chk: R changed while stalled");

  a_b_okay :
  assert property (bvalid |-> bresp == AXI_RESP_OKAY)
  else $error("fsh_axil_chk: BRESP %0d", bresp);

  a_r_okay :
  assert property (rvalid |-> rresp == AXI_RESP_OKAY)
  else $error("fsh_axil_chk: RRESP %0d", rresp);

endmodule

bind fsh_top fsh_axil_chk u_fsh_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .irq    (irq),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr (s_axil_awaddr),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .bresp  (s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr (s_axil_araddr),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp)
);
