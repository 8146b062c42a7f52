// Reorder buffer checker

module fsh_rob_chk
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [NUM_RD_PORTS-1:0]                  m_axi_rd_rready,
    input logic                                     rob_ctl_resp_valid,
    input logic                                     rob_idx_bag_ready,
    input logic                                     rob_deq_valid,
    input rel_t                                     rob_deq_piece,
    input logic                                     pool_pipe_en,
    input logic                                     rob_issue_free_valid,
    input logic [NUM_RD_PORTS-1:0]                  rob_issue_id_free_valid,
    input logic [NUM_RD_PORTS-1:0]                  beat_valid,
    input logic [NUM_RD_PORTS-1:0][ROB_ENTRY_W-1:0] beat_entry
);

  localparam int GAP_W = $clog2(FP_ADD_STAGES + 1);

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |->
      (m_axi_rd_rready == '0) && !rob_ctl_resp_valid && !rob_idx_bag_ready && !rob_deq_valid &&
      !rob_issue_free_valid && (rob_issue_id_free_valid == '0))
  else $error("fsh_rob_chk: valid or ready set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Read data always accepted once out of reset
  a_rready :
  assert property (1'b1 |=> m_axi_rd_rready == '1)
  else $error("fsh_rob_chk: rready low outside reset");

  // Release register holds while the pipeline is stalled
  a_release_hold :
  assert property (!pool_pipe_en |=> $stable(
      rob_deq_valid
  ) && (!rob_deq_valid || $stable(
      rob_deq_piece
  )))
  else $error("fsh_rob_chk: release register changed while stalled");

  // A row lands on one port only
  if (NUM_RD_PORTS > 1) begin : g_two_ports
    a_entry_one_port :
    assert property (!(beat_valid[0] && beat_valid[1] && (beat_entry[0] == beat_entry[1])))
    else $error("fsh_rob_chk: entry %0d written by both ports", beat_entry[0]);
  end

  // Enabled cycles since the last piece into each accumulator lane half
  logic [NUM_ACC-1:0][1:0][GAP_W-1:0] gap_q;
  logic taken;
  logic [1:0] taken_halves;
  logic spaced;

  assign taken = rob_deq_valid && pool_pipe_en && !rob_deq_piece.empty;
  assign taken_halves = (rob_deq_piece.fmt != FMT_FP32) ? 2'b11 :
                        (rob_deq_piece.half ? 2'b10 : 2'b01);

  always_comb begin
    spaced = 1'b1;
    for (int h = 0; h < 2; h++) begin
      if (taken_halves[h] && (gap_q[rob_deq_piece.acc][h] < GAP_W'(FP_ADD_STAGES))) begin
        spaced = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '1;
    end else if (pool_pipe_en) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        for (int h = 0; h < 2; h++) begin
          if (taken && (rob_deq_piece.acc == ACC_W'(a)) && taken_halves[h]) begin
            gap_q[a][h] <= GAP_W'(1);
          end else if (gap_q[a][h] != '1) begin
            gap_q[a][h] <= gap_q[a][h] + GAP_W'(1);
          end
        end
      end
    end
  end

  a_spacing :
  assert property (taken |-> spaced)
  else
    $error(
        "fsh_rob_chk: accumulator %0d lanes used again within %0d enabled cycles",
        rob_deq_piece.acc,
        FP_ADD_STAGES
    );

endmodule

bind fsh_rob fsh_rob_chk #(
    .NUM_RD_PORTS(NUM_RD_PORTS)
) u_fsh_rob_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .m_axi_rd_rready        (m_axi_rd_rready),
    .rob_ctl_resp_valid     (rob_ctl_resp_valid),
    .rob_idx_bag_ready      (rob_idx_bag_ready),
    .rob_deq_valid          (rob_deq_valid),
    .rob_deq_piece          (rob_deq_piece),
    .pool_pipe_en           (pool_pipe_en),
    .rob_issue_free_valid   (rob_issue_free_valid),
    .rob_issue_id_free_valid(rob_issue_id_free_valid),
    .beat_valid             (beat_valid),
    .beat_entry             (beat_entry)
);
