// Command processor register file checker

module fsh_cmd_regs_chk
  import fsh_pkg::*;
#(
    parameter int RING_IDX_W = 16,
    parameter int CQ_COUNT_W = $clog2(CQ_DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     irq,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_bready,
    input logic [              1:0] s_axil_bresp,
    input logic                     s_axil_rvalid,
    input logic                     s_axil_rready,
    input logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [              1:0] s_axil_rresp,
    input logic [   RING_IDX_W-1:0] ring_size_q,
    input logic [   RING_IDX_W-1:0] ring_tail_q,
    input logic [   CQ_COUNT_W-1:0] cq_regs_count,
    input logic                     cq_regs_valid,
    input logic [ HOT_COUNTERS-1:0] cmd_hot_count_clear,
    input logic                     cmd_hot_inject_arm,
    input logic [GRAD_COUNTERS-1:0] cmd_grad_count_clear,
    input logic                     cmd_grad_inject_arm
);

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  a_hot_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |->
      (cmd_hot_count_clear == '0) && !cmd_hot_inject_arm)
  else $error("fsh_cmd_regs_chk: cache clear or injection set during reset");

  a_grad_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |->
      (cmd_grad_count_clear == '0) && !cmd_grad_inject_arm)
  else $error("fsh_cmd_regs_chk: gradient clear or injection set during reset");


  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Responses held until taken
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("fsh_cmd_regs_chk: write response dropped while stalled");

  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata))
  else $error("fsh_cmd_regs_chk: read data changed while stalled");

  a_resp_okay :
  assert property ((s_axil_bresp == AXI_RESP_OKAY) && (s_axil_rresp == AXI_RESP_OKAY))
  else $error("fsh_cmd_regs_chk: response other than OKAY");

  // Tail stays inside the ring
  a_tail_range :
  assert property ((ring_size_q == '0) ? (ring_tail_q == '0) : (ring_tail_q < ring_size_q))
  else $error("fsh_cmd_regs_chk: tail %0d outside ring of %0d", ring_tail_q, ring_size_q);

  // Interrupt only with entries
  a_irq_entries :
  assert property (irq |-> cq_regs_valid && (cq_regs_count != '0))
  else $error("fsh_cmd_regs_chk: interrupt with an empty completion queue");

  // Only the counters that a write clears get a clear pulse
  a_hot_clear_levels :
  assert property (!cmd_hot_count_clear[HOT_CNT_ENTRIES] && !cmd_hot_count_clear[HOT_CNT_BEATS])
  else $error("fsh_cmd_regs_chk: clear pulse for HOT_ENTRIES or HOT_FILL");

  a_count_valid :
  assert property (cq_regs_valid == (cq_regs_count != '0))
  else $error("fsh_cmd_regs_chk: queue count %0d and head valid disagree", cq_regs_count);

endmodule

bind fsh_cmd_regs fsh_cmd_regs_chk #(
    .RING_IDX_W(RING_IDX_W),
    .CQ_COUNT_W(CQ_COUNT_W)
) u_fsh_cmd_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .irq                 (irq),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .ring_size_q         (ring_size_q),
    .ring_tail_q         (ring_tail_q),
    .cq_regs_count       (cq_regs_count),
    .cq_regs_valid       (cq_regs_valid),
    .cmd_hot_count_clear (cmd_hot_count_clear),
    .cmd_hot_inject_arm  (cmd_hot_inject_arm),
    .cmd_grad_count_clear(cmd_grad_count_clear),
    .cmd_grad_inject_arm (cmd_grad_inject_arm)
);
