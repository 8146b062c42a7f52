// Pooling unit checker

module fsh_pool_chk
  import fsh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  deq_pool_valid,
    input dpiece_t               deq_pool_piece,
    input logic                  pool_pipe_en,
    input logic    [NUM_ACC-1:0] pool_rob_acc_free,
    input logic                  pool_spad_valid,
    input logic                  spad_pool_ready,
    input pvec_t                 pool_spad_vec,
    input logic                  read_mean
);

  localparam int HALVES = 2;
  localparam int SINCE_W = 4;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [SERIAL_W-1:0] serial;
    logic [FEAT_W-1:0]   feature;
  } bag_tag_t;

  pctl_t in_ctl;
  logic in_rows;
  logic in_enter;
  logic in_weighted;
  bag_tag_t in_tag;
  logic [NUM_ACC-1:0][HALVES-1:0] touch;
  logic [NUM_ACC-1:0][HALVES-1:0][SINCE_W-1:0] since_q;
  logic [NUM_ACC-1:0] owner_q;
  bag_tag_t owner_tag_q[NUM_ACC];
  logic [CHUNK_W-1:0] owner_chunk_q[NUM_ACC];
  logic [NUM_ACC-1:0] owner_written_q;
  logic out_accept;
  bag_tag_t out_tag;
  logic [NUM_ACC-1:0] out_match;
  logic [NUM_ACC-1:0] out_unwritten;

  assign in_ctl = deq_pool_piece.ctl;
  assign in_rows = deq_pool_valid && !in_ctl.empty;
  assign in_enter = in_rows && pool_pipe_en;
  assign in_weighted = in_rows && in_ctl.mode == MODE_WSUM;
  assign in_tag = '{job: in_ctl.meta.job, serial: in_ctl.meta.serial, feature: in_ctl.feature};

  // Lanes of each accumulator the entering piece adds into
  always_comb begin
    touch = '0;
    for (int h = 0; h < HALVES; h++) begin
      if (in_enter && (in_ctl.fmt != FMT_FP32 || int'(in_ctl.half) == h))
        touch[in_ctl.acc][h] = 1'b1;
    end
  end

  // Count enabled cycles since the last piece into each accumulator half.
  // Two pieces into the same lanes need FP_ADD_STAGES - 1 enabled cycles
  // between them, so the sum is back at the adder input.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '1;
    end else if (pool_pipe_en) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        for (int h = 0; h < HALVES; h++) begin
          if (touch[a][h]) since_q[a][h] <= '0;
          else if (since_q[a][h] != '1) since_q[a][h] <= since_q[a][h] + SINCE_W'(1);
        end
      end
    end
  end

  // Find the accumulator of every chunk written
  assign out_accept = pool_spad_valid && spad_pool_ready;
  assign out_tag = '{
          job: pool_spad_vec.meta.job,
          serial: pool_spad_vec.meta.serial,
          feature: pool_spad_vec.feature
      };

  always_comb begin
    for (int a = 0; a < NUM_ACC; a++) begin
      out_match[a] = owner_q[a] && owner_tag_q[a] == out_tag;
      out_unwritten[a] = out_match[a] && !owner_written_q[a] &&
                         owner_chunk_q[a] != pool_spad_vec.chunk;
    end
  end

  // Shadow the owner of every accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
      owner_written_q <= '0;
    end else begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (pool_rob_acc_free[a]) begin
          owner_q[a] <= 1'b0;
          owner_written_q[a] <= 1'b0;
        end else begin
          if (in_enter && in_ctl.acc == ACC_W'(a)) begin
            owner_q[a] <= 1'b1;
            owner_tag_q[a] <= in_tag;
            owner_chunk_q[a] <= in_ctl.chunk;
          end
          if (out_accept && out_match[a] && owner_chunk_q[a] == pool_spad_vec.chunk) begin
            owner_written_q[a] <= 1'b1;
          end
        end
      end
    end
  end

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
                   edge_seen && !rst_n |-> !pool_spad_valid && pool_rob_acc_free == '0)
  else $error("fsh_pool_chk: output valid or accumulator free during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Common enable
  a_enable :
  assert property (pool_pipe_en == !(pool_spad_valid && !spad_pool_ready))
  else $error("fsh_pool_chk: enable does not follow the output register and ready");

  a_out_hold :
  assert property (pool_spad_valid && !spad_pool_ready |=> pool_spad_valid && $stable(
      pool_spad_vec
  ))
  else $error("fsh_pool_chk: output changed while stalled");

  // Adder loop spacing
  for (genvar a = 0; a < NUM_ACC; a++) begin : g_acc
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      a_spacing :
      assert property (touch[a][h] |-> since_q[a][h] >= SINCE_W'(FP_ADD_STAGES - 1))
      else
        $error(
            "fsh_pool_chk: accumulator %0d half %0d fed again after %0d enabled cycles",
            a,
            h,
            since_q[a][h] + 1
        );
    end

    a_free_owned :
    assert property (pool_rob_acc_free[a] |-> owner_q[a])
    else $error("fsh_pool_chk: accumulator %0d freed without a bag", a);
  end

  // The free that follows the last chunk covers chunks already written
  a_last_chunk_last :
  assert property (out_accept && pool_spad_vec.last_chunk |-> out_unwritten == '0)
  else $error("fsh_pool_chk: last chunk written before chunks of accumulators %b", out_unwritten);

  // Shared multiplier
  a_mul_shared :
  assert property (!(read_mean && in_weighted))
  else $error("fsh_pool_chk: mean multiply and weighted term in the same cycle");

  // Accumulator ownership
  a_first_row_owner :
  assert property (in_enter && in_ctl.first_row |->
                   !owner_q[in_ctl.acc] || owner_tag_q[in_ctl.acc] == in_tag)
  else $error("fsh_pool_chk: first row into accumulator %0d held by another bag", in_ctl.acc);

  a_row_owner :
  assert property (in_enter && !in_ctl.first_row |->
                   owner_q[in_ctl.acc] && owner_tag_q[in_ctl.acc] == in_tag)
  else $error("fsh_pool_chk: row into accumulator %0d not loaded by its bag", in_ctl.acc);

endmodule

bind fsh_pool fsh_pool_chk u_fsh_pool_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .deq_pool_valid   (deq_pool_valid),
    .deq_pool_piece   (deq_pool_piece),
    .pool_pipe_en     (pool_pipe_en),
    .pool_rob_acc_free(pool_rob_acc_free),
    .pool_spad_valid  (pool_spad_valid),
    .spad_pool_ready  (spad_pool_ready),
    .pool_spad_vec    (pool_spad_vec),
    .read_mean        (read_mean)
);
