// Bag walker

module fsh_idx_walk
  import fsh_pkg::*;
  import fsh_idx_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input jinfo_t job_info[MAX_JOBS],

    // Table RAM write
    input logic                  table_we,
    input logic                  table_half,
    input logic    [TABLE_W-1:0] table_index,
    input wtable_t               table_fields,

    // Sample blocks
    input  logic  blk_valid,
    output logic  blk_ready,
    input  oblk_t blk,

    // Offset ring
    input  logic [OFF_RING_DEPTH-1:0] ring_valid,
    input  logic [OFF_RING_DEPTH-1:0] ring_err,
    output logic                      ring_rd_en,
    output logic [    OFF_RING_W-1:0] ring_rd_slot,
    output logic                      ring_head_rd_en,
    output logic [    OFF_RING_W-1:0] ring_head_slot,
    input  logic [    AXI_DATA_W-1:0] ring_rd_data,
    input  logic [  LIST_ENTRY_W-1:0] ring_head_data,
    output logic [               1:0] ring_retire_valid,
    output logic [    OFF_RING_W-1:0] ring_retire_slot [2],
    output logic [    OFF_FREE_W-1:0] ring_free_count,

    // Bag records
    output logic    tok_valid,
    input  logic    tok_ready,
    output tokrec_t tok,

    // Row records
    output logic    rec_valid,
    input  logic    rec_ready,
    output rowrec_t rec,

    // Index and weight ranges
    output logic    irange_valid,
    input  logic    irange_ready,
    output lrange_t irange,
    output logic    wrange_valid,
    input  logic    wrange_ready,
    output lrange_t wrange
);

  localparam int TABLE_RAM_DEPTH = 2 * (2 ** TABLE_W);
  localparam int TABLE_RAM_W = TABLE_W + 1;
  localparam int TOK_DEPTH = 8;
  localparam int REC_DEPTH = 256;
  localparam int RANGE_DEPTH = 4;
  localparam int TOK_LEVEL_W = $clog2(TOK_DEPTH + 1);
  localparam int REC_LEVEL_W = $clog2(REC_DEPTH + 5);
  localparam int RANGE_LEVEL_W = $clog2(RANGE_DEPTH + 1);
  localparam int PIPE_W = 2;

  // Walk position
  logic                         walk_blk_valid_q;
  oblk_t                        walk_blk_q;
  logic    [BLOCK_OFFSET_W-1:0] walk_offset_q;
  logic    [        FEAT_W-1:0] walk_feature_q;
  logic                         walk_end_q;
  logic                         walk_ifirst_q;
  logic                         walk_wfirst_q;
  logic    [    2**TABLE_W-1:0] walk_chain_q;

  // Stage 1, ring read
  logic                         walk_valid_q1;
  logic                         walk_end_q1;
  logic                         walk_dense_q1;
  logic    [         JOB_W-1:0] walk_job_q1;
  logic    [      SAMPLE_W-1:0] walk_sample_q1;
  logic                         walk_last_sample_q1;
  logic    [        FEAT_W-1:0] walk_feature_q1;
  logic    [BLOCK_OFFSET_W-1:0] walk_offset_q1;
  logic                         walk_straddle_q1;
  logic                         walk_err_low_q1;
  logic                         walk_err_high_q1;
  logic                         walk_wide_q1;

  // Stage 2, bag checks
  logic                         walk_valid_q2;
  logic                         walk_end_q2;
  logic                         walk_dense_q2;
  logic    [         JOB_W-1:0] walk_job_q2;
  logic    [      SAMPLE_W-1:0] walk_sample_q2;
  logic                         walk_last_sample_q2;
  logic    [        FEAT_W-1:0] walk_feature_q2;
  logic                         walk_err_low_q2;
  logic                         walk_err_high_q2;
  logic                         walk_wide_q2;
  logic    [              31:0] walk_low_q2;
  logic    [              31:0] walk_high_q2;
  logic                         walk_low_bad_q2;
  logic                         walk_high_bad_q2;
  wtable_t                      walk_table_q2;
  wtable_t                      walk_table_rd;

  // Output FIFO levels
  logic    [   TOK_LEVEL_W-1:0] tok_level;
  logic    [   REC_LEVEL_W-1:0] rec_level;
  logic    [ RANGE_LEVEL_W-1:0] irange_level;
  logic    [ RANGE_LEVEL_W-1:0] wrange_level;

  jinfo_t                       walk_info;
  jinfo_t                       info_q2;
  logic    [        PIPE_W-1:0] in_flight;
  logic                         credit_ok;
  logic                         rec_credit_ok;
  logic                         dense_step;
  logic    [       TABLE_W-1:0] step_table;
  logic    [       TABLE_W-1:0] step_entry;
  logic    [        FEAT_W-1:0] block_width;
  logic                         last_offset;
  logic                         last_step;
  logic                         step_straddle;
  logic    [    OFF_RING_W-1:0] slot_low;
  logic    [    OFF_RING_W-1:0] slot_high;
  logic                         ring_ready;
  logic                         step_fire;
  logic                         end_fire;
  logic                         block_done;
  logic                         blk_load;
  logic    [      SAMPLE_W-1:0] step_sample;

  logic    [  LIST_ENTRY_W-1:0] entry_low;
  logic    [  LIST_ENTRY_W-1:0] entry_high;
  logic                         low_bad;
  logic                         high_bad;

  logic                         bag_decreasing;
  logic    [     BAG_LEN_W-1:0] bag_len;
  logic                         bag_offset_err;
  logic                         bag_read_err;
  logic                         bag_poison;
  logic                         bag_has_rows;
  logic                         job_first;
  logic    [       TABLE_W-1:0] bag_table;
  tokrec_t                      tok_push;
  rowrec_t                      rec_push;
  lrange_t                      irange_push;
  lrange_t                      wrange_push;
  logic                         tok_push_valid;
  logic                         rec_push_valid;
  logic                         irange_push_valid;
  logic                         wrange_push_valid;

  assign walk_info = job_info[walk_blk_q.job];

  // Room for this step and every step in flight in each output FIFO
  assign in_flight = PIPE_W'(walk_valid_q1) + PIPE_W'(walk_valid_q2);
  assign rec_credit_ok = (REC_LEVEL_W'(rec_level) + REC_LEVEL_W'(in_flight) <
      REC_LEVEL_W'(REC_DEPTH));
  assign credit_ok = rec_credit_ok &&
      (TOK_LEVEL_W'(tok_level) + TOK_LEVEL_W'(in_flight) < TOK_LEVEL_W'(TOK_DEPTH)) &&
      (RANGE_LEVEL_W'(irange_level) + RANGE_LEVEL_W'(in_flight) < RANGE_LEVEL_W'(RANGE_DEPTH)) &&
      (RANGE_LEVEL_W'(wrange_level) + RANGE_LEVEL_W'(in_flight) < RANGE_LEVEL_W'(RANGE_DEPTH));

  // Current step, feature 0 is the dense vector. A backward block holds one
  // table and takes one step per sample.
  assign dense_step = (walk_feature_q == '0);
  assign step_table = TABLE_W'(walk_feature_q - FEAT_W'(1));
  assign step_entry = walk_info.backward ? '0 : step_table;
  assign block_width = walk_info.backward ? FEAT_W'(1) : walk_info.last_feature;
  assign last_offset = (BLOCK_SAMPLES_W'(walk_offset_q) + BLOCK_SAMPLES_W'(1) ==
      walk_blk_q.samples);
  assign last_step = walk_info.backward | (walk_feature_q == walk_info.last_feature);
  assign step_straddle = last_offset & walk_blk_q.straddle;
  assign slot_low = walk_blk_q.base + OFF_RING_W'(step_entry);
  assign slot_high = walk_blk_q.base + OFF_RING_W'(block_width) + OFF_RING_W'(step_entry);
  assign step_sample = walk_info.idx64 ? SAMPLE_W'({walk_blk_q.block, walk_offset_q[2:0]}) :
      SAMPLE_W'({walk_blk_q.block, walk_offset_q});

  // Wait for the offsets of the bag
  assign ring_ready = dense_step |
      (ring_valid[slot_low] & (~step_straddle | ring_valid[slot_high]));

  assign step_fire = walk_blk_valid_q & ~walk_end_q & ring_ready & credit_ok;
  assign end_fire = walk_blk_valid_q & walk_end_q & rec_credit_ok;
  assign block_done = step_fire & last_step & last_offset;
  assign blk_load = ~walk_blk_valid_q | (block_done & ~walk_blk_q.last) | end_fire;
  assign blk_ready = blk_load;

  // Read the offsets and the table fields
  assign ring_rd_en = step_fire & ~dense_step;
  assign ring_rd_slot = slot_low;
  assign ring_head_rd_en = step_fire & ~dense_step & step_straddle;
  assign ring_head_slot = slot_high;

  // Free the ring entries after the last sample of the block
  assign ring_retire_valid[0] = step_fire & ~dense_step & last_offset;
  assign ring_retire_valid[1] = step_fire & ~dense_step & last_offset & walk_blk_q.next_extra;
  assign ring_retire_slot[0] = slot_low;
  assign ring_retire_slot[1] = slot_high;

  // Count the extra block free only after the last block, so entries free in ring order. The
  // extra entry of a backward block directly follows its only entry and frees with it.
  always_comb begin
    ring_free_count = OFF_FREE_W'(ring_retire_valid[0]);
    if (walk_info.backward) begin
      ring_free_count = OFF_FREE_W'(ring_retire_valid[0]) + OFF_FREE_W'(ring_retire_valid[1]);
    end else if (end_fire && walk_blk_q.next_extra) begin
      ring_free_count = OFF_FREE_W'(walk_info.last_feature);
    end
  end

  // Walk samples and features
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_blk_valid_q <= 1'b0;
      walk_end_q       <= 1'b0;
      walk_valid_q1    <= 1'b0;
      walk_end_q1      <= 1'b0;
      walk_valid_q2    <= 1'b0;
      walk_end_q2      <= 1'b0;
    end else begin
      if (blk_load) begin
        walk_blk_valid_q <= blk_valid;
        walk_end_q       <= 1'b0;
      end else if (block_done) begin
        walk_end_q <= 1'b1;
      end
      walk_valid_q1 <= step_fire | end_fire;
      walk_end_q1   <= end_fire;
      walk_valid_q2 <= walk_valid_q1;
      walk_end_q2   <= walk_end_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_load && blk_valid) begin
      walk_blk_q     <= blk;
      walk_offset_q  <= '0;
      walk_feature_q <= blk.feature;
    end else if (step_fire) begin
      if (last_step) begin
        walk_feature_q <= walk_blk_q.feature;
        walk_offset_q  <= walk_offset_q + BLOCK_OFFSET_W'(1);
      end else begin
        walk_feature_q <= walk_feature_q + FEAT_W'(1);
      end
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (step_fire || end_fire) begin
      walk_dense_q1       <= dense_step;
      walk_job_q1         <= walk_blk_q.job;
      walk_sample_q1      <= step_sample;
      walk_last_sample_q1 <= (step_sample + SAMPLE_W'(1) == walk_info.batch);
      walk_feature_q1     <= walk_feature_q;
      walk_offset_q1      <= walk_offset_q;
      walk_straddle_q1    <= step_straddle;
      walk_err_low_q1     <= ring_err[slot_low];
      walk_err_high_q1    <= step_straddle ? ring_err[slot_high] : ring_err[slot_low];
      walk_wide_q1        <= walk_info.idx64;
    end
  end

  fsh_ram_1r1w #(
      .WIDTH($bits(wtable_t)),
      .DEPTH(TABLE_RAM_DEPTH)
  ) u_table_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (table_we),
      .wr_addr({table_half, table_index}),
      .wr_data(table_fields),
      .rd_en  (step_fire & ~dense_step),
      .rd_addr(TABLE_RAM_W'({walk_info.table_half, step_table})),
      .rd_data(walk_table_rd)
  );

  // Pick the two offsets of the bag
  always_comb begin
    if (walk_wide_q1) begin
      entry_low = ring_rd_data[LIST_ENTRY_W*walk_offset_q1[2:0]+:LIST_ENTRY_W];
      entry_high = walk_straddle_q1 ? ring_head_data :
          ring_rd_data[LIST_ENTRY_W*(32'(walk_offset_q1[2:0])+1)+:LIST_ENTRY_W];
      low_bad = (entry_low[63:32] != '0);
      high_bad = (entry_high[63:32] != '0);
    end else begin
      entry_low = LIST_ENTRY_W'(ring_rd_data[32*walk_offset_q1+:32]);
      entry_high = walk_straddle_q1 ? LIST_ENTRY_W'(ring_head_data[31:0]) :
          LIST_ENTRY_W'(ring_rd_data[32*(32'(walk_offset_q1)+1)+:32]);
      low_bad = entry_low[31];
      high_bad = entry_high[31];
    end
  end

  // Stage 2
  always_ff @(posedge clk) begin
    if (walk_valid_q1) begin
      walk_dense_q2       <= walk_dense_q1;
      walk_job_q2         <= walk_job_q1;
      walk_sample_q2      <= walk_sample_q1;
      walk_last_sample_q2 <= walk_last_sample_q1;
      walk_feature_q2     <= walk_feature_q1;
      walk_err_low_q2     <= walk_err_low_q1;
      walk_err_high_q2    <= walk_err_high_q1;
      walk_wide_q2        <= walk_wide_q1;
      walk_low_q2         <= entry_low[31:0];
      walk_high_q2        <= entry_high[31:0];
      walk_low_bad_q2     <= low_bad;
      walk_high_bad_q2    <= high_bad;
      walk_table_q2       <= walk_table_rd;
    end
  end

  assign info_q2 = job_info[walk_job_q2];

  // Offsets from a failed read are not checked, and a bag with both kinds reports the lower code
  assign bag_decreasing = (walk_high_q2 < walk_low_q2);
  assign bag_len = walk_high_q2 - walk_low_q2;
  assign bag_offset_err = (~walk_err_low_q2 & walk_low_bad_q2) |
      (~walk_err_high_q2 & walk_high_bad_q2) |
      (~walk_err_low_q2 & ~walk_err_high_q2 & bag_decreasing);
  assign bag_read_err = walk_err_low_q2 | walk_err_high_q2;
  assign bag_poison = ~walk_dense_q2 & (bag_offset_err | bag_read_err);
  assign bag_has_rows = walk_dense_q2 | (~bag_poison & (bag_len != '0));

  always_comb begin
    tok_push.job = walk_job_q2;
    tok_push.sample = walk_sample_q2;
    tok_push.last_sample = walk_last_sample_q2;
    tok_push.feature = walk_feature_q2;
    tok_push.poison = bag_poison;
    tok_push.err = ERR_NONE;
    if (walk_dense_q2) begin
      tok_push.fmt  = info_q2.dense_bf16 ? FMT_BF16 : FMT_FP32;
      tok_push.mode = MODE_SUM;
      tok_push.rows = BAG_LEN_W'(1);
    end else begin
      tok_push.fmt  = walk_table_q2.fmt;
      tok_push.mode = info_q2.mode;
      tok_push.rows = bag_poison ? '0 : bag_len;
      if (bag_offset_err) begin
        tok_push.err = ERR_OFFSET;
      end else if (bag_read_err) begin
        tok_push.err = ERR_RD;
      end
    end
  end

  always_comb begin
    rec_push.kind        = walk_end_q2 ? REC_END : (walk_dense_q2 ? REC_DENSE : REC_TABLE);
    rec_push.job         = walk_job_q2;
    rec_push.half        = info_q2.table_half;
    rec_push.table_index = bag_table;
    rec_push.rows        = walk_dense_q2 ? BAG_LEN_W'(1) : bag_len;
    rec_push.first       = (walk_sample_q2 == '0);
    rec_push.dim         = info_q2.dim;
    rec_push.weighted    = ~walk_dense_q2 & (info_q2.mode == MODE_WSUM);
    rec_push.dense_bf16  = info_q2.dense_bf16;
    rec_push.backward    = info_q2.backward;
  end

  assign bag_table = TABLE_W'(walk_feature_q2 - FEAT_W'(1));

  // The first bag of a backward job is a table bag, which starts the job's ranges itself
  assign job_first = (walk_sample_q2 == '0) &
      (walk_feature_q2 == (info_q2.backward ? FEAT_W'(1) : FEAT_W'(0)));

  always_comb begin
    irange_push.first = walk_ifirst_q | job_first;
    irange_push.chain = walk_chain_q[bag_table] & ~job_first;
    irange_push.table_index = bag_table;
    irange_push.base = walk_table_q2.index_addr;
    irange_push.start = walk_low_q2;
    irange_push.len = bag_len;
    irange_push.wide = walk_wide_q2;
    wrange_push.first = walk_wfirst_q | job_first;
    wrange_push.chain = walk_chain_q[bag_table] & ~job_first;
    wrange_push.table_index = bag_table;
    wrange_push.base = walk_table_q2.weight_addr;
    wrange_push.start = walk_low_q2;
    wrange_push.len = bag_len;
    wrange_push.wide = 1'b0;
  end

  assign tok_push_valid = walk_valid_q2 & ~walk_end_q2;
  assign rec_push_valid = walk_valid_q2 & (walk_end_q2 | bag_has_rows);
  assign irange_push_valid = walk_valid_q2 & ~walk_end_q2 & ~walk_dense_q2 & bag_has_rows;
  assign wrange_push_valid = irange_push_valid & (info_q2.mode == MODE_WSUM);

  // Mark the first range of each job, which never shares a beat with an earlier one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ifirst_q <= 1'b0;
      walk_wfirst_q <= 1'b0;
    end else if (walk_valid_q2 && !walk_end_q2 && job_first) begin
      walk_ifirst_q <= ~irange_push_valid;
      walk_wfirst_q <= ~wrange_push_valid;
    end else begin
      if (irange_push_valid) begin
        walk_ifirst_q <= 1'b0;
      end
      if (wrange_push_valid) begin
        walk_wfirst_q <= 1'b0;
      end
    end
  end

  // A range continues the last range of its table unless a poisoned bag came between
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_chain_q <= '0;
    end else if (walk_valid_q2 && !walk_end_q2) begin
      if (job_first) begin
        walk_chain_q <= '0;
        if (!walk_dense_q2 && bag_has_rows) begin
          walk_chain_q[bag_table] <= 1'b1;
        end
      end else if (!walk_dense_q2 && bag_poison) begin
        walk_chain_q[bag_table] <= 1'b0;
      end else if (!walk_dense_q2 && bag_has_rows) begin
        walk_chain_q[bag_table] <= 1'b1;
      end
    end
  end

  // Output queues
  fsh_fifo #(
      .WIDTH($bits(tokrec_t)),
      .DEPTH(TOK_DEPTH)
  ) u_tok_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tok_push_valid),
      .push_ready(),
      .push_data (tok_push),
      .pop_valid (tok_valid),
      .pop_ready (tok_ready),
      .pop_data  (tok),
      .level     (tok_level)
  );

  fsh_idx_queue #(
      .WIDTH($bits(rowrec_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rec_push_valid),
      .push_ready(),
      .push_data (rec_push),
      .pop_valid (rec_valid),
      .pop_ready (rec_ready),
      .pop_data  (rec),
      .level     (rec_level)
  );

  fsh_fifo #(
      .WIDTH($bits(lrange_t)),
      .DEPTH(RANGE_DEPTH)
  ) u_irange_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(irange_push_valid),
      .push_ready(),
      .push_data (irange_push),
      .pop_valid (irange_valid),
      .pop_ready (irange_ready),
      .pop_data  (irange),
      .level     (irange_level)
  );

  fsh_fifo #(
      .WIDTH($bits(lrange_t)),
      .DEPTH(RANGE_DEPTH)
  ) u_wrange_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wrange_push_valid),
      .push_ready(),
      .push_data (wrange_push),
      .pop_valid (wrange_valid),
      .pop_ready (wrange_ready),
      .pop_data  (wrange),
      .level     (wrange_level)
  );

endmodule
