// Pooling unit

module fsh_pool
  import fsh_pkg::*;
#(
    parameter int LANES = POOL_LANES
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    deq_pool_valid,
    input  dpiece_t deq_pool_piece,
    output logic    pool_pipe_en,
    output logic    pool_spad_valid,
    input  logic    spad_pool_ready,
    output pvec_t   pool_spad_vec
);

  localparam int LOOP_IN = FP_MUL_STAGES - 1;
  localparam int LOOP_OUT = FP_MUL_STAGES + FP_ADD_STAGES - 1;
  localparam int TAIL = FP_MUL_STAGES;
  localparam int GROUP_LANES = 8;
  localparam int GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;
  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;

  typedef logic [LANES-1:0][31:0] lanes_t;
  typedef logic [LANES-1:0][15:0] bf16_lanes_t;

  if (LANES < 2 || LANES > POOL_LANES || LANES % 2 != 0) begin : g_lanes_check
    $error("fsh_pool: LANES %0d must be even and 2 to %0d", LANES, POOL_LANES);
  end

  // Map the built lanes onto the chunk and write the lanes left out as zero
  function automatic lanes_t built_data(logic [POOL_LANES*32-1:0] data);
    for (int lane = 0; lane < LANES; lane++) begin
      built_data[lane] = data[32*pool_lane_position(LANES, lane)+:32];
    end
  endfunction

  function automatic logic [POOL_LANES*16-1:0] chunk_data(logic [LANES-1:0][15:0] data);
    chunk_data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      chunk_data[16*pool_lane_position(LANES, lane)+:16] = data[lane];
    end
  endfunction

  // Hold the whole pipeline while a chunk waits in the skid register. The
  // enable is a flop output, so its buffer tree to every lane of the
  // reorder buffer, dequantizer and pooling unit has the whole cycle.
  logic en;
  logic skid_valid_q;

  assign en = !skid_valid_q;
  assign pool_pipe_en = en;

  // Accumulators

  lanes_t [NUM_ACC-1:0] acc_term_pick;
  lanes_t [NUM_ACC-1:0] acc_exit_pick;
  lanes_t acc_term_data;
  lanes_t acc_exit_data;
  logic [NUM_ACC-1:0] acc_poison_q;
  logic [NUM_ACC-1:0] acc_half_q;
  err_e acc_err_q[NUM_ACC];

  // Form the weighted term or delay the plain one

  lanes_t in_data;
  pctl_t capture_ctl_q;
  lanes_t capture_data_q;
  lanes_t mul_a;
  logic [GROUPS-1:0][31:0] mul_b;
  lanes_t product;
  lanes_t [FP_MUL_STAGES-1:0] plain_q;

  assign in_data = built_data(deq_pool_piece.data);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_mul
    fsh_fp32_mul u_mul (
        .clk    (clk),
        .en     (en),
        .a      (mul_a[lane]),
        .b      (mul_b[lane/GROUP_LANES]),
        .product(product[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (en) plain_q <= {plain_q[FP_MUL_STAGES-2:0], in_data};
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
  assign exit_mask = LANES'(pool_built_mask(
      LANES,
      pool_lane_mask(exit_ctl.meta.dim, exit_ctl.chunk, exit_ctl.fmt == FMT_FP32, exit_ctl.half)
  ));

  // A piece spaced exactly one loop depth behind the previous one into the
  // same lanes takes the sum at the adder output, before it is written back.
  // The first row adds -0.0, which returns every value exactly, -0.0 included.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_loop
    logic bypass;
    logic [31:0] held;
    logic [31:0] loop_a;
    logic [31:0] loop_b;

    assign bypass = exit_write && exit_ctl.acc == term_ctl.acc && exit_mask[lane];
    assign held   = bypass ? loop_sum[lane] : acc_term_data[lane];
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

  // Keep every accumulator in its own flops behind an AND-OR read mux.
  // Yosys turns a read at a variable index into a memory or a shift cell
  // far wider than the flow accepts.
  for (genvar a = 0; a < NUM_ACC; a++) begin : g_acc
    logic   term_select;
    logic   exit_select;
    lanes_t acc_q;

    assign term_select = term_ctl.acc == ACC_W'(a);
    assign exit_select = exit_ctl.acc == ACC_W'(a);

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (en && exit_write && exit_select && exit_mask[lane]) acc_q[lane] <= loop_sum[lane];
      end
    end

    assign acc_term_pick[a] = term_select ? acc_q : '0;
    assign acc_exit_pick[a] = exit_select ? acc_q : '0;
  end

  always_comb begin
    acc_term_data = '0;
    acc_exit_data = '0;
    for (int a = 0; a < NUM_ACC; a++) begin
      acc_term_data |= acc_term_pick[a];
      acc_exit_data |= acc_exit_pick[a];
    end
  end

  // Detect a finished chunk

  logic [LANES-1:0] exit_chunk_mask;
  logic exit_two_halves;
  logic exit_finish;
  logic exit_poison;
  err_e exit_err;
  pctl_t finish_ctl;
  lanes_t finish_data;

  // An FP32 chunk is complete when the second of its two last-row halves leaves
  assign exit_chunk_mask = LANES'(pool_built_mask(
      LANES, pool_lane_mask(exit_ctl.meta.dim, exit_ctl.chunk, 1'b0, 1'b0)
  ));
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

  // Take the leaving lanes from the adder and the rest from the accumulator.
  // The next bag may write this accumulator from the following cycle on.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_finish
    assign finish_data[lane] = exit_mask[lane] ? loop_sum[lane] : acc_exit_data[lane];
  end

  // Track the chunk state of every accumulator

  // The state is cleared as the chunk finishes, because the next bag's pieces
  // leave the loop only after the last piece of the previous one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_poison_q <= '0;
      acc_half_q   <= '0;
      for (int a = 0; a < NUM_ACC; a++) begin
        acc_err_q[a] <= ERR_NONE;
      end
    end else if (en && exit_write) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (exit_ctl.acc == ACC_W'(a)) begin
          if (exit_finish) begin
            acc_poison_q[a] <= 1'b0;
            acc_half_q[a] <= 1'b0;
            acc_err_q[a] <= ERR_NONE;
          end else begin
            acc_poison_q[a] <= acc_poison_q[a] || exit_ctl.poison;
            acc_err_q[a] <= err_first(acc_err_q[a], exit_ctl.err);
            if (exit_ctl.last_row) acc_half_q[a] <= 1'b1;
          end
        end
      end
    end
  end

  // Capture the finished chunk

  logic capture_valid_q;
  logic [TAIL-1:0] tail_valid_q;
  pctl_t tail_ctl_q[TAIL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_valid_q <= 1'b0;
      tail_valid_q <= '0;
    end else if (en) begin
      capture_valid_q <= exit_finish;
      tail_valid_q <= {tail_valid_q[TAIL-2:0], capture_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      capture_ctl_q <= finish_ctl;
      tail_ctl_q[0] <= capture_ctl_q;
      for (int i = 1; i < TAIL; i++) begin
        tail_ctl_q[i] <= tail_ctl_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en && exit_finish) begin
      capture_data_q <= finish_data;
    end
  end

  // Select the multiplier operands

  // The mean multiply borrows the weight multiplier. The reorder buffer keeps
  // weighted pieces out of the one input slot that a mean chunk takes.
  logic mean_next;

  assign mean_next = exit_finish && exit_ctl.mode == MODE_MEAN && !exit_ctl.empty;

  // Register the mean select in every lane and the reciprocal in every group
  // of eight lanes, so that no copy drives more than eight multipliers. A
  // group's weight operand takes the select of its first lane. The keep stops
  // Yosys from merging the identical copies back into one flop.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_operand
    logic mean_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mean_q <= 1'b0;
      end else if (en) begin
        mean_q <= mean_next;
      end
    end

    assign mul_a[lane] = mean_q ? capture_data_q[lane] : in_data[lane];
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_weight
    logic [31:0] recip_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (en) recip_q <= exit_ctl.recip;
    end

    assign mul_b[group] = g_operand[group*GROUP_LANES].mean_q ? recip_q
                                                              : deq_pool_piece.ctl.weight;
  end

  // Hold a plain chunk beside the multiplier

  // Round before the hold, which halves its flops. A mean chunk takes the
  // product instead, so its rounded copy is never used.
  bf16_lanes_t capture_rounded;
  bf16_lanes_t hold_q[TAIL];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_hold
    fsh_fp32_to_bf16 u_round (
        .fp32(capture_data_q[lane]),
        .bf16(capture_rounded[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (en) begin
      hold_q[0] <= capture_rounded;
      for (int i = 1; i < TAIL; i++) begin
        hold_q[i] <= hold_q[i-1];
      end
    end
  end

  // Round and register the chunk

  /* verilator lint_off UNUSEDSIGNAL */
  pctl_t final_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic final_mean;
  logic [POOL_LANES-1:0] final_mask;
  logic [LANES-1:0][15:0] final_data;
  pvec_t final_vec;

  assign final_ctl  = tail_ctl_q[TAIL-1];
  assign final_mean = final_ctl.mode == MODE_MEAN && !final_ctl.empty;
  assign final_mask = pool_lane_mask(final_ctl.meta.dim, final_ctl.chunk, 1'b0, 1'b0);

  // Lanes above D are written as +0.0 whatever the bag
  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    localparam int POSITION = pool_lane_position(LANES, lane);

    logic [15:0] mean_rounded;
    logic [15:0] rounded;

    fsh_fp32_to_bf16 u_round (
        .fp32(product[lane]),
        .bf16(mean_rounded)
    );

    assign rounded = final_mean ? mean_rounded : hold_q[TAIL-1][lane];

    always_comb begin
      if (!final_mask[POSITION] || (final_ctl.empty && !final_ctl.poison)) begin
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
    final_vec.data = chunk_data(final_data);
  end

  // Park the chunk that leaves the pipeline while the output register stalls
  logic  out_load;
  pvec_t skid_vec_q;

  assign out_load = !pool_spad_valid || spad_pool_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_spad_valid <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      pool_spad_valid <= skid_valid_q || tail_valid_q[TAIL-1];
      skid_valid_q <= 1'b0;
    end else if (en) begin
      skid_valid_q <= tail_valid_q[TAIL-1];
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      pool_spad_vec <= skid_valid_q ? skid_vec_q : final_vec;
    end
    if (en && !out_load) begin
      skid_vec_q <= final_vec;
    end
  end

endmodule
