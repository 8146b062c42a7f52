// Dequantizer checker

module fsh_deq_chk
  import fsh_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    pool_pipe_en,
    input logic    rob_deq_valid,
    input rel_t    rob_deq_piece,
    input logic    deq_pool_valid,
    input dpiece_t deq_pool_piece
);

  pctl_t in_ctl;
  logic [DEQ_STAGES-1:0] shadow_valid_q;
  pctl_t shadow_ctl_q[DEQ_STAGES];
  logic [POOL_LANES-1:0] out_nan_bad;
  logic [POOL_LANES-1:0] upper_mask;

  assign in_ctl = rob_deq_piece.ctl;

  // Shadow the piece control through the enabled pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else if (pool_pipe_en) begin
      shadow_valid_q <= {shadow_valid_q[DEQ_STAGES-2:0], rob_deq_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (pool_pipe_en) begin
      shadow_ctl_q[0] <= in_ctl;
      for (int i = 1; i < DEQ_STAGES; i++) shadow_ctl_q[i] <= shadow_ctl_q[i-1];
    end
  end

  // Flag lanes holding a NaN other than the canonical one
  always_comb begin
    for (int lane = 0; lane < POOL_LANES; lane++) begin
      logic [31:0] value;
      value = deq_pool_piece.data[32*lane+:32];
      out_nan_bad[lane] = value[30:23] == 8'hff && value[22:0] != '0 && value != FP32_QNAN;
    end
  end

  assign upper_mask = pool_lane_mask(
      rob_deq_piece.ctl.meta.dim, rob_deq_piece.ctl.chunk, 1'b0, 1'b0
  );

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |-> !deq_pool_valid)
  else $error("fsh_deq_chk: output valid during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Fixed depth with the control alongside
  a_latency :
  assert property (deq_pool_valid == shadow_valid_q[DEQ_STAGES-1])
  else
    $error("fsh_deq_chk: output valid is not the input valid %0d enabled cycles back", DEQ_STAGES);

  a_control :
  assert property (deq_pool_valid |-> deq_pool_piece.ctl == shadow_ctl_q[DEQ_STAGES-1])
  else $error("fsh_deq_chk: piece control changed on its way through");

  // Every stage holds while the enable is low
  a_hold :
  assert property (!pool_pipe_en |=> $stable(deq_pool_valid) && $stable(deq_pool_piece))
  else $error("fsh_deq_chk: output moved while the enable was low");

  // Legal pieces
  a_format :
  assert property (rob_deq_valid |-> rob_deq_piece.ctl.fmt <= FMT_FP8_E5M2)
  else $error("fsh_deq_chk: piece format %0d", rob_deq_piece.ctl.fmt);

  a_chunk :
  assert property (rob_deq_valid |-> rob_deq_piece.ctl.chunk <= CHUNK_W'(rob_deq_piece.ctl.meta.dim >> 2))
  else $error("fsh_deq_chk: chunk %0d beyond D", rob_deq_piece.ctl.chunk);

  a_half :
  assert property (rob_deq_valid && !rob_deq_piece.ctl.empty && rob_deq_piece.ctl.fmt == FMT_FP32 &&
                   rob_deq_piece.ctl.half |-> upper_mask[POOL_LANES/2])
  else $error("fsh_deq_chk: FP32 upper half beyond D");

  // Canonical NaN only
  a_nan :
  assert property (deq_pool_valid |-> out_nan_bad == '0)
  else $error("fsh_deq_chk: non-canonical NaN in lanes %h", out_nan_bad);

endmodule

bind fsh_deq fsh_deq_chk u_fsh_deq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pool_pipe_en  (pool_pipe_en),
    .rob_deq_valid (rob_deq_valid),
    .rob_deq_piece (rob_deq_piece),
    .deq_pool_valid(deq_pool_valid),
    .deq_pool_piece(deq_pool_piece)
);
