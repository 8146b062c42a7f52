// Pooling unit

module fsh_pool
  import fsh_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  deq_pool_valid,
    input  dpiece_t               deq_pool_piece,
    output logic                  pool_pipe_en,
    output logic    [NUM_ACC-1:0] pool_rob_acc_free,
    output logic                  pool_spad_valid,
    input  logic                  spad_pool_ready,
    output pvec_t                 pool_spad_vec
);

  localparam int LANES = POOL_LANES;
  localparam int LOOP_IN = FP_MUL_STAGES - 1;
  localparam int LOOP_OUT = FP_MUL_STAGES + FP_ADD_STAGES - 1;
  localparam int TAIL = FP_MUL_STAGES;
  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;

  typedef logic [LANES-1:0][31:0] lanes_t;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [SERIAL_W-1:0] serial;
    logic [FEAT_W-1:0]   feature;
  } bag_tag_t;

  // Keep the first error code of a chunk, lowest code first
  function automatic err_e err_first(err_e held, err_e incoming);
    if (held == ERR_NONE) return incoming;
    if (incoming == ERR_NONE) return held;
    return (incoming < held) ? incoming : held;
  endfunction

  function automatic bag_tag_t bag_tag(logic [JOB_W-1:0] job, logic [SERIAL_W-1:0] serial,
                                       logic [FEAT_W-1:0] feature);
    return '{job: job, serial: serial, feature: feature};
  endfunction

  // Hold the whole pipeline while a chunk waits at the output register. The
  // scratchpad drives its ready a few gates after its flops, which leaves
  // most of the cycle to the buffer tree of this enable.
  logic en;

  assign en = !(pool_spad_valid && !spad_pool_ready);
  assign pool_pipe_en = en;

  // Accumulators

  lanes_t acc_q[NUM_ACC];
  logic [NUM_ACC-1:0] acc_open_q;
  logic [NUM_ACC-1:0] acc_poison_q;
  logic [NUM_ACC-1:0] acc_half_q;
  err_e acc_err_q[NUM_ACC];
  bag_tag_t acc_tag_q[NUM_ACC];
  logic [NUM_ACC-1:0] acc_free_d;

  // Form the weighted term or delay the plain one

  lanes_t in_data;
  logic read_mean;
  pctl_t read_ctl_q;
  lanes_t mul_a;
  logic [31:0] mul_b;
  lanes_t product;
  lanes_t plain_q[FP_MUL_STAGES];

  assign in_data = deq_pool_piece.data;

  // The mean multiply borrows the weight multiplier. The reorder buffer never
  // has mean and weighted bags open together, so the two never meet here.
  assign mul_a   = read_mean ? acc_q[read_ctl_q.acc] : in_data;
  assign mul_b   = read_mean ? read_ctl_q.recip : deq_pool_piece.ctl.weight;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_mul
    fsh_fp32_mul u_mul (
        .clk    (clk),
        .en     (en),
        .a      (mul_a[lane]),
        .b      (mul_b),
        .product(product[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (en) begin
      plain_q[0] <= in_data;
      for (int i = 1; i < FP_MUL_STAGES; i++) begin
        plain_q[i] <= plain_q[i-1];
      end
    end
  end

  // Carry the piece control through the term stage and the loop

  logic [LOOP_OUT:0] piece_valid_q;
  pctl_t piece_ctl_q[LOOP_OUT+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_valid_q <= '0;
    end else if (en) begin
      piece_valid_q <= {piece_valid_q[LOOP_OUT-1:0], deq_pool_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      piece_ctl_q[0] <= deq_pool_piece.ctl;
      for (int i = 1; i <= LOOP_OUT; i++) begin
        piece_ctl_q[i] <= piece_ctl_q[i-1];
      end
    end
  end

  // Add into the accumulators

  // Each stage reads only some fields of the piece control
  /* verilator lint_off UNUSEDSIGNAL */
  pctl_t term_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic term_weighted;
  pctl_t exit_ctl;
  logic exit_write;
  logic [LANES-1:0] exit_mask;
  lanes_t loop_sum;

  assign term_ctl = piece_ctl_q[LOOP_IN];
  assign term_weighted = term_ctl.mode == MODE_WSUM && !term_ctl.empty;

  assign exit_ctl = piece_ctl_q[LOOP_OUT];
  assign exit_write = piece_valid_q[LOOP_OUT] && !exit_ctl.empty;
  assign exit_mask = pool_lane_mask(
      exit_ctl.meta.dim, exit_ctl.chunk, exit_ctl.fmt == FMT_FP32, exit_ctl.half
  );

  // A piece spaced exactly one loop depth behind the previous one into the
  // same lanes takes the sum at the adder output, before it is written back.
  // The first row adds -0.0, which returns every value exactly, -0.0 included.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_loop
    logic bypass;
    logic [31:0] held;
    logic [31:0] loop_a;
    logic [31:0] loop_b;

    assign bypass = exit_write && exit_ctl.acc == term_ctl.acc && exit_mask[lane];
    assign held   = bypass ? loop_sum[lane] : acc_q[term_ctl.acc][lane];
    assign loop_a = term_ctl.first_row ? FP32_NEG_ZERO : held;
    assign loop_b = term_weighted ? product[lane] : plain_q[FP_MUL_STAGES-1][lane];

    fsh_fp32_add u_add (
        .clk(clk),
        .en (en),
        .a  (loop_a),
        .b  (loop_b),
        .sum(loop_sum[lane])
    );
  end

  // Write back at the loop exit

  always_ff @(posedge clk) begin
    if (en && exit_write) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (exit_mask[lane]) acc_q[exit_ctl.acc][lane] <= loop_sum[lane];
      end
    end
  end

  // Detect a finished chunk

  logic [LANES-1:0] exit_chunk_mask;
  logic exit_two_halves;
  logic exit_finish;
  logic exit_poison;
  err_e exit_err;
  pctl_t finish_ctl;

  // An FP32 chunk is complete when the second of its two last-row halves leaves
  assign exit_chunk_mask = pool_lane_mask(exit_ctl.meta.dim, exit_ctl.chunk, 1'b0, 1'b0);
  assign exit_two_halves = exit_ctl.fmt == FMT_FP32 && exit_chunk_mask[LANES/2];
  assign exit_finish = piece_valid_q[LOOP_OUT] &&
                       (exit_ctl.empty ||
                        (exit_ctl.last_row && (!exit_two_halves || acc_half_q[exit_ctl.acc])));
  assign exit_poison = exit_ctl.poison || (!exit_ctl.empty && acc_poison_q[exit_ctl.acc]);
  assign exit_err = exit_ctl.empty ? exit_ctl.err : err_first(
      acc_err_q[exit_ctl.acc], exit_ctl.err
  );

  always_comb begin
    finish_ctl = exit_ctl;
    finish_ctl.poison = exit_poison;
    finish_ctl.err = exit_err;
  end

  // Track the bag of every accumulator

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_open_q   <= '0;
      acc_poison_q <= '0;
      acc_half_q   <= '0;
      for (int a = 0; a < NUM_ACC; a++) begin
        acc_err_q[a] <= ERR_NONE;
        acc_tag_q[a] <= '0;
      end
    end else begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (acc_free_d[a]) begin
          acc_open_q[a] <= 1'b0;
          acc_poison_q[a] <= 1'b0;
          acc_half_q[a] <= 1'b0;
          acc_err_q[a] <= ERR_NONE;
        end else if (en && exit_write && exit_ctl.acc == ACC_W'(a)) begin
          acc_open_q[a] <= 1'b1;
          acc_tag_q[a] <= bag_tag(exit_ctl.meta.job, exit_ctl.meta.serial, exit_ctl.feature);
          acc_poison_q[a] <= acc_poison_q[a] || exit_ctl.poison;
          acc_err_q[a] <= err_first(acc_err_q[a], exit_ctl.err);
          if (exit_ctl.last_row && exit_two_halves) acc_half_q[a] <= !acc_half_q[a];
        end
      end
    end
  end

  // Read the finished chunk for the mean multiply

  logic read_valid_q;
  logic [TAIL-1:0] tail_valid_q;
  pctl_t tail_ctl_q[TAIL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      tail_valid_q <= '0;
    end else if (en) begin
      read_valid_q <= exit_finish;
      tail_valid_q <= {tail_valid_q[TAIL-2:0], read_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      read_ctl_q <= finish_ctl;
      tail_ctl_q[0] <= read_ctl_q;
      for (int i = 1; i < TAIL; i++) begin
        tail_ctl_q[i] <= tail_ctl_q[i-1];
      end
    end
  end

  assign read_mean = read_valid_q && read_ctl_q.mode == MODE_MEAN && !read_ctl_q.empty;

  // Round and register the chunk

  /* verilator lint_off UNUSEDSIGNAL */
  pctl_t final_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic final_mean;
  logic [LANES-1:0] final_mask;
  logic [LANES-1:0][15:0] final_data;
  pvec_t final_vec;

  assign final_ctl  = tail_ctl_q[TAIL-1];
  assign final_mean = final_ctl.mode == MODE_MEAN && !final_ctl.empty;
  assign final_mask = pool_lane_mask(final_ctl.meta.dim, final_ctl.chunk, 1'b0, 1'b0);

  // Lanes above D are written as +0.0 whatever the bag
  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    logic [31:0] result;
    logic [15:0] rounded;

    assign result = final_mean ? product[lane] : acc_q[final_ctl.acc][lane];

    fsh_fp32_to_bf16 u_round (
        .fp32(result),
        .bf16(rounded)
    );

    always_comb begin
      if (!final_mask[lane] || (final_ctl.empty && !final_ctl.poison)) begin
        final_data[lane] = '0;
      end else if (final_ctl.poison) begin
        final_data[lane] = BF16_QNAN;
      end else begin
        final_data[lane] = rounded;
      end
    end
  end

  always_comb begin
    final_vec.meta = final_ctl.meta;
    final_vec.feature = final_ctl.feature;
    final_vec.chunk = final_ctl.chunk;
    final_vec.last_chunk = final_ctl.chunk == CHUNK_W'(final_ctl.meta.dim >> 2);
    final_vec.poison = final_ctl.poison;
    final_vec.err = final_ctl.err;
    final_vec.data = final_data;
  end

  logic out_empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_spad_valid <= 1'b0;
    end else if (en) begin
      pool_spad_valid <= tail_valid_q[TAIL-1];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      pool_spad_vec <= final_vec;
      out_empty_q   <= final_ctl.empty;
    end
  end

  // Free the accumulators of a bag once its last chunk is taken

  logic out_accept;
  bag_tag_t out_tag;

  assign out_accept = pool_spad_valid && spad_pool_ready;
  assign out_tag = bag_tag(
      pool_spad_vec.meta.job, pool_spad_vec.meta.serial, pool_spad_vec.feature
  );

  always_comb begin
    for (int a = 0; a < NUM_ACC; a++) begin
      acc_free_d[a] = out_accept && pool_spad_vec.last_chunk && !out_empty_q &&
                      acc_open_q[a] && acc_tag_q[a] == out_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_rob_acc_free <= '0;
    end else begin
      pool_rob_acc_free <= acc_free_d;
    end
  end

endmodule
