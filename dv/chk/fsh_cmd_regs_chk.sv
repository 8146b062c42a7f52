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
    input logic                     wr_fire,
    input logic [  AXIL_ADDR_W-1:0] wr_addr,
    input logic [              1:0] cmd_spad_ecc_clear,
    input logic [ HOT_COUNTERS-1:0] cmd_hot_count_clear,
    input logic                     cmd_hot_inject_arm,
    input logic [GRAD_COUNTERS-1:0] cmd_grad_count_clear,
    input logic                     cmd_grad_inject_arm
);

  // Addresses of the counters that a write clears
  localparam logic [AXIL_ADDR_W-1:0] ECC_CORRECTED_ADDR = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] ECC_UNCORRECTED_ADDR = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] HOT_LOOKUPS_ADDR = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] HOT_UPDATED_ADDR = 12'h0D4;
  localparam logic [AXIL_ADDR_W-1:0] GRAD_CONTRIB_ADDR = 12'h0B0;

  logic [  AXIL_ADDR_W-1:0] wr_word;
  logic [              1:0] ecc_clear_expected;
  logic [ HOT_COUNTERS-1:0] hot_clear_expected;
  logic [GRAD_COUNTERS-1:0] grad_clear_expected;

  // Decode the accepted write into the clears it must give
  assign wr_word = {wr_addr[AXIL_ADDR_W-1:2], 2'b00};

  always_comb begin
    ecc_clear_expected[0] = wr_fire && (wr_word == ECC_CORRECTED_ADDR);
    ecc_clear_expected[1] = wr_fire && (wr_word == ECC_UNCORRECTED_ADDR);
    for (int c = 0; c < HOT_COUNTERS; c++) begin
      if (c == int'(HOT_CNT_UPDATED)) begin
        hot_clear_expected[c] = wr_fire && (wr_word == HOT_UPDATED_ADDR);
      end else if ((c == int'(HOT_CNT_ENTRIES)) || (c == int'(HOT_CNT_BEATS))) begin
        hot_clear_expected[c] = 1'b0;
      end else begin
        hot_clear_expected[c] = wr_fire && (wr_word == HOT_LOOKUPS_ADDR + AXIL_ADDR_W'(4 * c));
      end
    end
    for (int c = 0; c < GRAD_COUNTERS; c++) begin
      grad_clear_expected[c] = wr_fire && (wr_word == GRAD_CONTRIB_ADDR + AXIL_ADDR_W'(4 * c));
    end
  end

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

  // Each clear pulses exactly in the cycle in which a write to its register is accepted
  a_ecc_clear_write :
  assert property (cmd_spad_ecc_clear == ecc_clear_expected)
  else
    $error(
        "fsh_cmd_regs_chk: ECC clear %b, expected %b for the write accepted in this cycle",
        cmd_spad_ecc_clear,
        ecc_clear_expected
    );

  a_hot_clear_write :
  assert property (cmd_hot_count_clear == hot_clear_expected)
  else
    $error(
        "fsh_cmd_regs_chk: cache counter clear %b, expected %b for the write accepted in this cycle",
        cmd_hot_count_clear,
        hot_clear_expected
    );

  a_grad_clear_write :
  assert property (cmd_grad_count_clear == grad_clear_expected)
  else
    $error(
        "fsh_cmd_regs_chk: gradient counter clear %b, expected %b for the write accepted in this cycle",
        cmd_grad_count_clear,
        grad_clear_expected
    );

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
    .wr_fire             (wr_fire),
    .wr_addr             (wr_addr),
    .cmd_spad_ecc_clear  (cmd_spad_ecc_clear),
    .cmd_hot_count_clear (cmd_hot_count_clear),
    .cmd_hot_inject_arm  (cmd_hot_inject_arm),
    .cmd_grad_count_clear(cmd_grad_count_clear),
    .cmd_grad_inject_arm (cmd_grad_inject_arm)
);
