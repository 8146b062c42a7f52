// Pooling unit checker

module fsh_pool_chk
  import fsh_pkg::*;
#(
    parameter int LANES  = POOL_LANES,
    parameter int GROUPS = (LANES + 7) / 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                deq_pool_valid,
    input dpiece_t             deq_pool_piece,
    input logic                pool_pipe_en,
    input logic                skid_valid,
    input logic                pool_spad_valid,
    input logic                spad_pool_ready,
    input pvec_t               pool_spad_vec,
    input logic                capture_mean,
    input logic                exit_valid,
    input logic                exit_write,
    input pctl_t               exit_ctl,
    input logic    [LANES-1:0] exit_mask,
    input logic                exit_finish
);

  localparam int HALVES = 2;
  localparam int SINCE_W = 4;
  localparam int TAG_W = JOB_W + SERIAL_W + FEAT_W;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [SERIAL_W-1:0] serial;
    logic [FEAT_W-1:0]   feature;
  } bag_tag_t;

  function automatic bag_tag_t piece_tag(pctl_t ctl);
    return '{job: ctl.meta.job, serial: ctl.meta.serial, feature: ctl.feature};
  endfunction

  pctl_t in_ctl;
  logic in_rows;
  logic in_enter;
  logic in_weighted;
  bag_tag_t in_tag;
  logic [NUM_ACC-1:0][HALVES-1:0] touch;
  logic [NUM_ACC-1:0][HALVES-1:0][SINCE_W-1:0] since_q;
  logic [NUM_ACC-1:0][HALVES-1:0] owner_q;
  bag_tag_t owner_tag_q[NUM_ACC][HALVES];

  assign in_ctl = deq_pool_piece.ctl;
  assign in_rows = deq_pool_valid && !in_ctl.empty;
  assign in_enter = in_rows && pool_pipe_en;
  assign in_weighted = in_rows && in_ctl.mode == MODE_WSUM;
  assign in_tag = piece_tag(in_ctl);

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

  // Note the bag that last loaded each accumulator half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else begin
      for (int a = 0; a < NUM_ACC; a++) begin
        for (int h = 0; h < HALVES; h++) begin
          if (touch[a][h] && in_ctl.first_row) begin
            owner_q[a][h] <= 1'b1;
            owner_tag_q[a][h] <= in_tag;
          end
        end
      end
    end
  end

  // Model the unfinished chunk of every accumulator at its write port. A
  // chunk holds the whole accumulator, whose poison, error and half state
  // are shared by all lanes, until its last piece is written, or the second
  // of its two last-row halves for FP32.
  logic acc_write;
  bag_tag_t write_tag;
  logic [POOL_LANES-1:0] write_chunk_mask;
  logic write_two_halves;
  logic [HALVES-1:0] write_last;
  logic [NUM_ACC-1:0] pending_q;
  bag_tag_t pending_tag_q[NUM_ACC];
  logic [NUM_ACC-1:0][HALVES-1:0] pending_last_q;
  logic write_same_chunk;
  logic [HALVES-1:0] write_last_all;
  logic write_completes;
  logic [LANES-1:0] write_clash;

  assign acc_write = pool_pipe_en && exit_write;
  assign write_tag = piece_tag(exit_ctl);
  assign write_chunk_mask = pool_lane_mask(exit_ctl.meta.dim, exit_ctl.chunk, 1'b0, 1'b0);
  assign write_two_halves = exit_ctl.fmt == FMT_FP32 && write_chunk_mask[POOL_LANES/2];
  assign write_same_chunk = pending_q[exit_ctl.acc] && pending_tag_q[exit_ctl.acc] == write_tag;

  always_comb begin
    write_last = '0;
    if (exit_ctl.last_row) begin
      if (exit_ctl.fmt != FMT_FP32) write_last = '1;
      else write_last[exit_ctl.half] = 1'b1;
    end
    write_last_all = write_last | (write_same_chunk ? pending_last_q[exit_ctl.acc] : '0);
    write_completes = write_two_halves ? write_last_all == '1 : write_last_all != '0;
    write_clash = '0;
    if (exit_ctl.first_row && pending_q[exit_ctl.acc] && !write_same_chunk) begin
      write_clash = exit_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      pending_last_q <= '0;
    end else if (acc_write) begin
      pending_q[exit_ctl.acc] <= !write_completes;
      pending_tag_q[exit_ctl.acc] <= write_tag;
      pending_last_q[exit_ctl.acc] <= write_last_all;
    end
  end

  // Count the chunks of every bag written so far
  logic out_accept;
  bag_tag_t out_tag;
  logic [CHUNK_W:0] written_q[2**TAG_W];

  assign out_accept = pool_spad_valid && spad_pool_ready;
  assign out_tag = '{
          job: pool_spad_vec.meta.job,
          serial: pool_spad_vec.meta.serial,
          feature: pool_spad_vec.feature
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 2 ** TAG_W; t++) written_q[t] <= '0;
    end else if (out_accept) begin
      if (pool_spad_vec.last_chunk) written_q[out_tag] <= '0;
      else written_q[out_tag] <= written_q[out_tag] + 1'b1;
    end
  end

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |-> !pool_spad_valid)
  else $error("fsh_pool_chk: output valid during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Common enable
  a_enable :
  assert property (pool_pipe_en == !skid_valid)
  else $error("fsh_pool_chk: enable does not follow the skid register");

  a_skid_behind_output :
  assert property (skid_valid |-> pool_spad_valid)
  else $error("fsh_pool_chk: skid register full while the output register is empty");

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

      a_row_owner :
      assert property (touch[a][h] && !in_ctl.first_row |->
                       owner_q[a][h] && owner_tag_q[a][h] == in_tag)
      else $error("fsh_pool_chk: row into accumulator %0d half %0d not loaded by its bag", a, h);
    end
  end

  // Accumulator reuse
  a_reuse :
  assert property (acc_write |-> write_clash == '0)
  else
    $error(
        "fsh_pool_chk: first row overwrites lanes %h of accumulator %0d before its chunk finished",
        write_clash,
        exit_ctl.acc
    );

  a_capture :
  assert property (pool_pipe_en && exit_valid |->
                   exit_finish == (exit_ctl.empty || write_completes))
  else
    $error("fsh_pool_chk: chunk of accumulator %0d not taken as its last piece left", exit_ctl.acc);

  // Chunk order at the output
  a_last_chunk_last :
  assert property (out_accept && pool_spad_vec.last_chunk |->
                   written_q[out_tag] == (CHUNK_W + 1)'(pool_spad_vec.chunk))
  else
    $error(
        "fsh_pool_chk: last chunk written after %0d of %0d chunks",
        written_q[out_tag],
        pool_spad_vec.chunk
    );

  // Shared multiplier
  a_mul_shared :
  assert property (!(capture_mean && in_weighted))
  else $error("fsh_pool_chk: mean multiply and weighted term in the same cycle");

  // Operand select copies. They have no port, so they are read upward in the
  // pooling unit this checker is bound into.
  for (genvar lane = 1; lane < LANES; lane++) begin : g_mean_copy
    a_mean_copy :
    assert property (fsh_pool.g_operand[lane].mean_q == fsh_pool.g_operand[0].mean_q)
    else $error("fsh_pool_chk: mean select of lane %0d differs from lane 0", lane);
  end

  for (genvar group = 1; group < GROUPS; group++) begin : g_recip_copy
    a_recip_copy :
    assert property (fsh_pool.g_weight[group].recip_q == fsh_pool.g_weight[0].recip_q)
    else $error("fsh_pool_chk: reciprocal of group %0d differs from group 0", group);
  end

  // Cover points

  covergroup cg_pool_format_mode @(posedge clk iff (rst_n && in_enter));
    cp_format: coverpoint in_ctl.fmt {
      bins fp32 = {FMT_FP32};
      bins fp16 = {FMT_FP16};
      bins bf16 = {FMT_BF16};
      bins int8 = {FMT_INT8};
      bins int4 = {FMT_INT4};
      bins fp8_e4m3 = {FMT_FP8_E4M3};
      bins fp8_e5m2 = {FMT_FP8_E5M2};
    }
    cp_mode: coverpoint in_ctl.mode {
      bins sum = {MODE_SUM}; bins mean = {MODE_MEAN}; bins wsum = {MODE_WSUM};
    }
    x_format_mode: cross cp_format, cp_mode;
  endgroup

  cg_pool_format_mode u_cg_pool_format_mode = new;

  c_pool_empty_mean :
  cover property (deq_pool_valid && pool_pipe_en && in_ctl.empty && in_ctl.mode == MODE_MEAN);

  // Pieces of the adder loop, one entry per enabled cycle
  localparam int DIM_64 = 64 / DIM_STEP - 1;
  localparam int DIM_128 = 128 / DIM_STEP - 1;

  logic [FP_ADD_STAGES-1:0] loop_valid_q;
  bag_tag_t loop_tag_q[FP_ADD_STAGES];
  logic [1:0] loop_class_q[FP_ADD_STAGES];
  logic [1:0] in_class;
  int loop_pieces;
  int loop_bags;
  logic loop_one_class;

  assign in_class = int'(in_ctl.meta.dim) <= DIM_64 ? 2'd0 : int'(in_ctl.meta.dim) <= DIM_128 ? 2'd1 : 2'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_q <= '0;
    end else if (pool_pipe_en) begin
      loop_valid_q <= {loop_valid_q[FP_ADD_STAGES-2:0], in_rows};
    end
  end

  always_ff @(posedge clk) begin
    if (pool_pipe_en) begin
      loop_tag_q[0]   <= in_tag;
      loop_class_q[0] <= in_class;
      for (int i = 1; i < FP_ADD_STAGES; i++) begin
        loop_tag_q[i]   <= loop_tag_q[i-1];
        loop_class_q[i] <= loop_class_q[i-1];
      end
    end
  end

  function automatic bit seen_before(int i);
    for (int j = 0; j < i; j++) begin
      if (loop_valid_q[j] && loop_tag_q[j] == loop_tag_q[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Count the bags in the loop
  always_comb begin
    loop_pieces = 0;
    loop_bags = 0;
    loop_one_class = 1'b1;
    for (int i = 0; i < FP_ADD_STAGES; i++) begin
      if (loop_valid_q[i]) begin
        loop_pieces++;
        if (!seen_before(i)) loop_bags++;
        if (loop_class_q[i] != loop_class_q[0]) loop_one_class = 1'b0;
      end
    end
  end

  c_pool_interleave_d64 :
  cover property (loop_valid_q[0] && loop_one_class && loop_class_q[0] == 2'd0 && loop_bags == 4);

  c_pool_interleave_d128 :
  cover property (loop_valid_q[0] && loop_one_class && loop_class_q[0] == 2'd1 && loop_bags == 2);

  c_pool_interleave_d256 :
  cover property (loop_valid_q[0] && loop_one_class && loop_class_q[0] == 2'd2 && loop_bags == 1 &&
                  loop_pieces >= 3);

  // Back at the adder input after the minimum spacing, BF16 at D = 128
  logic min_spacing;

  always_comb begin
    min_spacing = 1'b0;
    for (int a = 0; a < NUM_ACC; a++) begin
      for (int h = 0; h < HALVES; h++) begin
        if (touch[a][h] && since_q[a][h] == SINCE_W'(FP_ADD_STAGES - 1)) min_spacing = 1'b1;
      end
    end
  end

  c_pool_min_spacing_bf16_d128 :
  cover property (min_spacing && in_ctl.fmt == FMT_BF16 && int'(in_ctl.meta.dim) == DIM_128);

endmodule

bind fsh_pool fsh_pool_chk #(
    .LANES (LANES),
    .GROUPS(GROUPS)
) u_fsh_pool_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .deq_pool_valid (deq_pool_valid),
    .deq_pool_piece (deq_pool_piece),
    .pool_pipe_en   (pool_pipe_en),
    .skid_valid     (skid_valid_q),
    .pool_spad_valid(pool_spad_valid),
    .spad_pool_ready(spad_pool_ready),
    .pool_spad_vec  (pool_spad_vec),
    .capture_mean   (g_operand[0].mean_q),
    .exit_valid     (piece_valid_q[LOOP_OUT]),
    .exit_write     (exit_write),
    .exit_ctl       (exit_ctl),
    .exit_mask      (exit_mask),
    .exit_finish    (exit_finish)
);
