// Interaction operand feed

module fsh_ia_feed
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int D_MAX = DEFAULT_D_MAX,
    localparam int STEP_W = $clog2(D_MAX),
    localparam int CHUNK_BITS = POOL_LANES * 16
) (
    input logic clk,
    input logic rst_n,

    // Read requests and their attributes
    input logic               ia_spad_rd_valid,
    input logic               ia_spad_rd_slot,
    input logic [ FEAT_W-1:0] ia_spad_rd_feature,
    input logic [ARRAY_N-1:0] ia_spad_rd_mask,
    input logic               seq_feed_rd_col,
    input logic               seq_feed_rd_diag,
    input logic               seq_feed_rd_first,
    input logic               seq_feed_rd_last,

    // Stream control
    input logic                 seq_feed_valid,
    input logic    [STEP_W-1:0] seq_feed_step,
    input logic                 seq_feed_first_tile,
    input logic                 seq_feed_sample_first,
    input logic                 seq_feed_load,
    input logic                 seq_feed_drain,
    input sample_t              seq_feed_sample,

    // Read responses
    input logic                  spad_ia_rd_valid,
    input logic [CHUNK_BITS-1:0] spad_ia_rd_data,
    input logic [   ARRAY_N-1:0] spad_ia_rd_ue,

    // Slot release
    output logic ia_spad_release,
    output logic ia_spad_release_slot,

    // Sample start and dense copy
    output logic           ia_flat_start_valid,
    output sample_t        ia_flat_start,
    output logic           ia_flat_dense_valid,
    output logic    [ 7:0] ia_flat_dense_index,
    output logic    [15:0] ia_flat_dense_data,

    // Array edge
    output logic [ARRAY_N*16-1:0] feed_pe_row,
    output logic [ARRAY_N*16-1:0] feed_pe_col,
    output logic [   ARRAY_N-1:0] feed_pe_load,
    output logic                  feed_comb_drain,

    // Sample status with ECC_UE merged
    output logic   feed_out_stat_valid,
    output sstat_t feed_out_stat
);

  localparam int CHUNK_ELEMS = POOL_LANES / ARRAY_N;
  localparam int CHUNK_SHIFT = $clog2(CHUNK_ELEMS);
  localparam int LANE_W = (ARRAY_N > 1) ? $clog2(ARRAY_N) : 1;
  localparam int ROW_SKEW = IA_COL_READ_OFFSET + IA_FEED_STAGES;
  localparam int COL_SKEW = IA_FEED_STAGES;
  localparam int LOAD_SKEW = IA_PE_INPUT_STAGES - 1 + BF16_MUL_STAGES;
  localparam int DRAIN_DELAY = IA_PE_INPUT_STAGES - 1 + BF16_MUL_STAGES + FP_ADD_STAGES;

  // Stream stages counted from the sequencer state
  localparam int STAGE_RESP = IA_RD_REQ_STAGES + SPAD_RD_LAT;
  localparam int STAGE_ROW_SEL = STAGE_RESP + IA_RD_CAPTURE_STAGES;
  localparam int STAGE_COL_SEL = STAGE_ROW_SEL + IA_COL_READ_OFFSET;
  localparam int STAGE_FEED = STAGE_COL_SEL + IA_FEED_STAGES;
  localparam int SAMPLE_STEPS_MIN = DIM_STEP;

  if (SPAD_RD_LAT < 1 || IA_RD_REQ_STAGES != 1 || IA_RD_CAPTURE_STAGES != 1 ||
      IA_COL_READ_OFFSET != 1 || IA_FEED_STAGES != 1) begin : g_stage_check
    $error("fsh_ia_feed: the feed is written for single read, capture and feed stages");
  end

  // The sample copy below is taken from the sequencer, which holds a sample
  // for at least SAMPLE_STEPS_MIN cycles.
  if (STAGE_COL_SEL >= SAMPLE_STEPS_MIN) begin : g_copy_check
    $error("fsh_ia_feed: sample copy stage %0d too late", STAGE_COL_SEL);
  end

  typedef struct packed {
    logic [STEP_W-1:0] step;
    logic              first_tile;
    logic              sample_first;
    logic              load;
    logic              drain;
  } ctl_t;

  typedef struct packed {
    logic               slot;
    logic [FEAT_W-1:0]  feature;
    logic [ARRAY_N-1:0] mask;
    logic               col;
    logic               diag;
    logic               first;
    logic               last;
  } rd_t;

  // Stream control pipeline
  logic [STAGE_FEED:2] feed_ctl_valid_q;
  ctl_t feed_ctl_q[2:STAGE_FEED];
  ctl_t ctl_in;

  assign ctl_in.step = seq_feed_step;
  assign ctl_in.first_tile = seq_feed_first_tile;
  assign ctl_in.sample_first = seq_feed_sample_first;
  assign ctl_in.load = seq_feed_load;
  assign ctl_in.drain = seq_feed_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_ctl_valid_q <= '0;
    end else begin
      feed_ctl_valid_q <= {feed_ctl_valid_q[STAGE_FEED-1:2], seq_feed_valid};
    end
  end

  always_ff @(posedge clk) begin
    feed_ctl_q[2] <= ctl_in;
    for (int stage = 3; stage <= STAGE_FEED; stage++) begin
      feed_ctl_q[stage] <= feed_ctl_q[stage-1];
    end
  end

  // Reads in flight
  logic [SPAD_RD_LAT:1] feed_rd_valid_q;
  rd_t feed_rd_q[1:SPAD_RD_LAT];
  rd_t rd_in;
  rd_t rd_resp;
  logic rd_resp_valid;

  assign rd_in.slot = ia_spad_rd_slot;
  assign rd_in.feature = ia_spad_rd_feature;
  assign rd_in.mask = ia_spad_rd_mask;
  assign rd_in.col = seq_feed_rd_col;
  assign rd_in.diag = seq_feed_rd_diag;
  assign rd_in.first = seq_feed_rd_first;
  assign rd_in.last = seq_feed_rd_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_rd_valid_q <= '0;
    end else begin
      feed_rd_valid_q <= SPAD_RD_LAT'({feed_rd_valid_q, ia_spad_rd_valid});
    end
  end

  always_ff @(posedge clk) begin
    feed_rd_q[1] <= rd_in;
    for (int stage = 2; stage <= SPAD_RD_LAT; stage++) begin
      feed_rd_q[stage] <= feed_rd_q[stage-1];
    end
  end

  assign rd_resp = feed_rd_q[SPAD_RD_LAT];
  assign rd_resp_valid = feed_rd_valid_q[SPAD_RD_LAT];

  // Capture responses
  logic [CHUNK_BITS-1:0] feed_row_chunk_q;
  logic [CHUNK_BITS-1:0] feed_col_chunk_q;
  logic feed_col_copy_q;
  logic row_take;
  logic col_take;

  assign row_take = spad_ia_rd_valid && rd_resp_valid && !rd_resp.col;
  assign col_take = spad_ia_rd_valid && rd_resp_valid && rd_resp.col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_col_copy_q <= 1'b0;
    end else begin
      feed_col_copy_q <= row_take && rd_resp.diag;
    end
  end

  // A diagonal tile reads its group once, and the column side takes the
  // chunk one cycle after the row side, as it would take its own read.
  always_ff @(posedge clk) begin
    if (row_take) begin
      feed_row_chunk_q <= spad_ia_rd_data;
    end
    if (col_take) begin
      feed_col_chunk_q <= spad_ia_rd_data;
    end else if (feed_col_copy_q) begin
      feed_col_chunk_q <= feed_row_chunk_q;
    end
  end

  // Select the element of the current step
  logic [CHUNK_SHIFT-1:0] row_phase;
  logic [CHUNK_SHIFT-1:0] col_phase;
  logic [ARRAY_N-1:0][15:0] row_element;
  logic [ARRAY_N-1:0][15:0] col_element;

  assign row_phase = CHUNK_SHIFT'(feed_ctl_q[STAGE_ROW_SEL].step);
  assign col_phase = CHUNK_SHIFT'(feed_ctl_q[STAGE_COL_SEL].step);

  always_comb begin
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      row_element[lane] = feed_row_chunk_q[(lane*CHUNK_ELEMS+int'(row_phase))*16+:16];
      col_element[lane] = feed_col_chunk_q[(lane*CHUNK_ELEMS+int'(col_phase))*16+:16];
      if (!feed_ctl_valid_q[STAGE_ROW_SEL]) row_element[lane] = '0;
      if (!feed_ctl_valid_q[STAGE_COL_SEL]) col_element[lane] = '0;
    end
  end

  // Skew the operands, lane i by i more cycles
  logic [15:0] dense_element;

  for (genvar lane = 0; lane < ARRAY_N; lane++) begin : g_skew
    logic [15:0] row_skew_q[ROW_SKEW+lane];
    logic [15:0] col_skew_q[COL_SKEW+lane];
    logic load_skew_q[LOAD_SKEW+lane];

    always_ff @(posedge clk) begin
      row_skew_q[0] <= row_element[lane];
      for (int stage = 1; stage < ROW_SKEW + lane; stage++) begin
        row_skew_q[stage] <= row_skew_q[stage-1];
      end
      col_skew_q[0] <= col_element[lane];
      for (int stage = 1; stage < COL_SKEW + lane; stage++) begin
        col_skew_q[stage] <= col_skew_q[stage-1];
      end
      load_skew_q[0] <= feed_ctl_q[STAGE_FEED].load || !feed_ctl_valid_q[STAGE_FEED];
      for (int stage = 1; stage < LOAD_SKEW + lane; stage++) begin
        load_skew_q[stage] <= load_skew_q[stage-1];
      end
    end

    assign feed_pe_row[lane*16+:16] = row_skew_q[ROW_SKEW+lane-1];
    assign feed_pe_col[lane*16+:16] = col_skew_q[COL_SKEW+lane-1];
    assign feed_pe_load[lane] = load_skew_q[LOAD_SKEW+lane-1];

    if (lane == 0) begin : g_dense
      assign dense_element = row_skew_q[0];
    end
  end

  // Drain token for column 0
  logic [DRAIN_DELAY-1:0] feed_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_drain_q <= '0;
    end else begin
      feed_drain_q <= {
        feed_drain_q[DRAIN_DELAY-2:0], feed_ctl_valid_q[STAGE_FEED] && feed_ctl_q[STAGE_FEED].drain
      };
    end
  end

  assign feed_comb_drain = feed_drain_q[DRAIN_DELAY-1];

  // Sample start and dense copy, aligned with the feed stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ia_flat_start_valid <= 1'b0;
      ia_flat_dense_valid <= 1'b0;
    end else begin
      ia_flat_start_valid <= feed_ctl_valid_q[STAGE_COL_SEL] && feed_ctl_q[STAGE_COL_SEL].sample_first;
      ia_flat_dense_valid <= feed_ctl_valid_q[STAGE_COL_SEL] && feed_ctl_q[STAGE_COL_SEL].first_tile;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_ctl_valid_q[STAGE_COL_SEL] && feed_ctl_q[STAGE_COL_SEL].sample_first) begin
      ia_flat_start <= seq_feed_sample;
    end
    if (feed_ctl_valid_q[STAGE_COL_SEL] && feed_ctl_q[STAGE_COL_SEL].first_tile) begin
      ia_flat_dense_index <= 8'(feed_ctl_q[STAGE_COL_SEL].step);
      ia_flat_dense_data  <= dense_element;
    end
  end

  // Lowest lane with an uncorrectable word
  logic feed_ue_valid_q;
  logic feed_ue_first_q;
  logic feed_ue_last_q;
  logic [ARRAY_N-1:0] feed_ue_lanes_q;
  logic [FEAT_W-1:0] feed_ue_base_q;
  logic [LANE_W-1:0] ue_lane;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_ue_valid_q <= 1'b0;
      ia_spad_release <= 1'b0;
    end else begin
      feed_ue_valid_q <= spad_ia_rd_valid && rd_resp_valid;
      ia_spad_release <= feed_ue_valid_q && feed_ue_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (spad_ia_rd_valid && rd_resp_valid) begin
      feed_ue_first_q <= rd_resp.first;
      feed_ue_last_q <= rd_resp.last;
      feed_ue_lanes_q <= spad_ia_rd_ue & rd_resp.mask;
      feed_ue_base_q <= rd_resp.feature;
      ia_spad_release_slot <= rd_resp.slot;
    end
  end

  always_comb begin
    ue_lane = '0;
    for (int lane = ARRAY_N - 1; lane >= 0; lane--) begin
      if (feed_ue_lanes_q[lane]) ue_lane = LANE_W'(lane);
    end
  end

  logic feed_hit_valid_q;
  logic feed_hit_first_q;
  logic feed_hit_last_q;
  logic feed_hit_q;
  logic [FEAT_W-1:0] feed_hit_feature_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_hit_valid_q <= 1'b0;
    end else begin
      feed_hit_valid_q <= feed_ue_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_ue_valid_q) begin
      feed_hit_first_q   <= feed_ue_first_q;
      feed_hit_last_q    <= feed_ue_last_q;
      feed_hit_q         <= feed_ue_lanes_q != '0;
      feed_hit_feature_q <= feed_ue_base_q + FEAT_W'(ue_lane);
    end
  end

  // Keep the lowest failing feature of the sample
  logic feed_acc_last_q;
  logic feed_acc_hit_q;
  logic [FEAT_W-1:0] feed_acc_feature_q;
  logic acc_hit;
  logic [FEAT_W-1:0] acc_feature;
  sstat_t merged;

  always_comb begin
    acc_hit = feed_acc_hit_q && !feed_hit_first_q;
    acc_feature = feed_acc_feature_q;
    if (feed_hit_q && (!acc_hit || feed_hit_feature_q < acc_feature)) begin
      acc_feature = feed_hit_feature_q;
    end
    acc_hit = acc_hit || feed_hit_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_acc_last_q <= 1'b0;
    end else begin
      feed_acc_last_q <= feed_hit_valid_q && feed_hit_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_hit_valid_q) begin
      feed_acc_hit_q     <= acc_hit;
      feed_acc_feature_q <= acc_feature;
    end
  end

  // Add an ECC_UE to the sample summary. The sample copy is taken before the
  // sample's first read reaches this stage and is replaced only after its
  // last read has passed it.
  always_comb begin
    merged = ia_flat_start.stat;
    if (feed_acc_hit_q) begin
      merged = sstat_add_err(ia_flat_start.stat, feed_acc_feature_q, ERR_ECC_UE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_out_stat_valid <= 1'b0;
    end else begin
      feed_out_stat_valid <= feed_acc_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_acc_last_q) begin
      feed_out_stat <= merged;
    end
  end

endmodule
