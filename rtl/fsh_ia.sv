// Interaction array and sequencer

module fsh_ia
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int D_MAX = DEFAULT_D_MAX,
    parameter int F_MAX = DEFAULT_F_MAX,
    localparam int CHUNK_IDX_W = ((D_MAX * ARRAY_N + 63) / 64 > 1) ? $clog2(
        (D_MAX * ARRAY_N + 63) / 64
    ) : 1,
    localparam int CHUNK_BITS = POOL_LANES * 16
) (
    input logic clk,
    input logic rst_n,

    // Sample start
    input  logic    spad_ia_start_valid,
    input  sample_t spad_ia_start,
    output logic    ia_spad_start_ready,

    // Operand reads
    output logic                   ia_spad_rd_valid,
    output logic                   ia_spad_rd_slot,
    output logic [     FEAT_W-1:0] ia_spad_rd_feature,
    output logic [CHUNK_IDX_W-1:0] ia_spad_rd_chunk,
    output logic [    ARRAY_N-1:0] ia_spad_rd_mask,
    input  logic                   spad_ia_rd_valid,
    input  logic [ CHUNK_BITS-1:0] spad_ia_rd_data,
    input  logic [    ARRAY_N-1:0] spad_ia_rd_ue,

    // Slot release
    output logic ia_spad_release,
    output logic ia_spad_release_slot,

    // Flatten unit
    output logic                     ia_flat_start_valid,
    output sample_t                  ia_flat_start,
    output logic                     ia_flat_row_valid,
    output logic    [    FEAT_W-1:0] ia_flat_row_feature,
    output logic    [    FEAT_W-1:0] ia_flat_row_col,
    output logic    [   ARRAY_N-1:0] ia_flat_row_mask,
    output logic    [ARRAY_N*32-1:0] ia_flat_row_data,
    output logic                     ia_flat_dense_valid,
    output logic    [           7:0] ia_flat_dense_index,
    output logic    [          15:0] ia_flat_dense_data,
    output logic                     ia_flat_done_valid,
    output sstat_t                   ia_flat_done
);

  localparam int STEP_W = $clog2(D_MAX);
  localparam int COMB_DEPTH = IA_BUS_STAGES + FP_ADD_STAGES - 1 + IA_COMBINE_STAGES;

  // Tiles and samples in flight between the sequencer and the output, with
  // the shortest tile and room for one more
  localparam int OUT_SPAN = DIM_STEP + IA_RD_REQ_STAGES + SPAD_RD_LAT + IA_RD_CAPTURE_STAGES +
      IA_COL_READ_OFFSET + IA_FEED_STAGES + IA_PE_INPUT_STAGES + BF16_MUL_STAGES +
      FP_ADD_STAGES + COMB_DEPTH + 2 * ARRAY_N;
  localparam int QUEUE_DEPTH = OUT_SPAN / DIM_STEP + 2;

  if (F_MAX > (1 << FEAT_W) || D_MAX > 256 || D_MAX % DIM_STEP != 0) begin : g_size_check
    $error("fsh_ia: F_MAX %0d or D_MAX %0d out of range", F_MAX, D_MAX);
  end

  logic seq_feed_rd_col;
  logic seq_feed_rd_diag;
  logic seq_feed_rd_first;
  logic seq_feed_rd_last;
  logic seq_feed_valid;
  logic [STEP_W-1:0] seq_feed_step;
  logic seq_feed_first_tile;
  logic seq_feed_sample_first;
  logic seq_feed_load;
  logic seq_feed_drain;
  sample_t seq_feed_sample;
  logic seq_out_tile_valid;
  logic [FEAT_W-1:0] seq_out_tile_row;
  logic [FEAT_W-1:0] seq_out_tile_col;
  logic seq_out_tile_diag;
  logic [FEAT_W-1:0] seq_out_tile_last_feature;
  logic seq_out_tile_last;
  logic [ARRAY_N*16-1:0] feed_pe_row;
  logic [ARRAY_N*16-1:0] feed_pe_col;
  logic [ARRAY_N-1:0] feed_pe_load;
  logic feed_comb_drain;
  logic feed_out_stat_valid;
  sstat_t feed_out_stat;
  logic [ARRAY_N*32-1:0] comb_out_result;
  logic comb_out_start;

  fsh_ia_seq #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX)
  ) u_seq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .spad_ia_start_valid      (spad_ia_start_valid),
      .spad_ia_start            (spad_ia_start),
      .ia_spad_start_ready      (ia_spad_start_ready),
      .ia_spad_rd_valid         (ia_spad_rd_valid),
      .ia_spad_rd_slot          (ia_spad_rd_slot),
      .ia_spad_rd_feature       (ia_spad_rd_feature),
      .ia_spad_rd_chunk         (ia_spad_rd_chunk),
      .ia_spad_rd_mask          (ia_spad_rd_mask),
      .seq_feed_rd_col          (seq_feed_rd_col),
      .seq_feed_rd_diag         (seq_feed_rd_diag),
      .seq_feed_rd_first        (seq_feed_rd_first),
      .seq_feed_rd_last         (seq_feed_rd_last),
      .seq_feed_valid           (seq_feed_valid),
      .seq_feed_step            (seq_feed_step),
      .seq_feed_first_tile      (seq_feed_first_tile),
      .seq_feed_sample_first    (seq_feed_sample_first),
      .seq_feed_load            (seq_feed_load),
      .seq_feed_drain           (seq_feed_drain),
      .seq_feed_sample          (seq_feed_sample),
      .seq_out_tile_valid       (seq_out_tile_valid),
      .seq_out_tile_row         (seq_out_tile_row),
      .seq_out_tile_col         (seq_out_tile_col),
      .seq_out_tile_diag        (seq_out_tile_diag),
      .seq_out_tile_last_feature(seq_out_tile_last_feature),
      .seq_out_tile_last        (seq_out_tile_last)
  );

  fsh_ia_feed #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX)
  ) u_feed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ia_spad_rd_valid     (ia_spad_rd_valid),
      .ia_spad_rd_slot      (ia_spad_rd_slot),
      .ia_spad_rd_feature   (ia_spad_rd_feature),
      .ia_spad_rd_mask      (ia_spad_rd_mask),
      .seq_feed_rd_col      (seq_feed_rd_col),
      .seq_feed_rd_diag     (seq_feed_rd_diag),
      .seq_feed_rd_first    (seq_feed_rd_first),
      .seq_feed_rd_last     (seq_feed_rd_last),
      .seq_feed_valid       (seq_feed_valid),
      .seq_feed_step        (seq_feed_step),
      .seq_feed_first_tile  (seq_feed_first_tile),
      .seq_feed_sample_first(seq_feed_sample_first),
      .seq_feed_load        (seq_feed_load),
      .seq_feed_drain       (seq_feed_drain),
      .seq_feed_sample      (seq_feed_sample),
      .spad_ia_rd_valid     (spad_ia_rd_valid),
      .spad_ia_rd_data      (spad_ia_rd_data),
      .spad_ia_rd_ue        (spad_ia_rd_ue),
      .ia_spad_release      (ia_spad_release),
      .ia_spad_release_slot (ia_spad_release_slot),
      .ia_flat_start_valid  (ia_flat_start_valid),
      .ia_flat_start        (ia_flat_start),
      .ia_flat_dense_valid  (ia_flat_dense_valid),
      .ia_flat_dense_index  (ia_flat_dense_index),
      .ia_flat_dense_data   (ia_flat_dense_data),
      .feed_pe_row          (feed_pe_row),
      .feed_pe_col          (feed_pe_col),
      .feed_pe_load         (feed_pe_load),
      .feed_comb_drain      (feed_comb_drain),
      .feed_out_stat_valid  (feed_out_stat_valid),
      .feed_out_stat        (feed_out_stat)
  );

  // Processing elements, operands moving right and down
  logic [15:0] pe_row[ARRAY_N][ARRAY_N+1];
  logic pe_load[ARRAY_N][ARRAY_N+1];
  logic [15:0] pe_col[ARRAY_N+1][ARRAY_N];
  logic [ARRAY_N*32-1:0] pe_comb_sum[ARRAY_N];

  for (genvar row = 0; row < ARRAY_N; row++) begin : g_row
    assign pe_row[row][0]  = feed_pe_row[row*16+:16];
    assign pe_load[row][0] = feed_pe_load[row];
    assign pe_col[0][row]  = feed_pe_col[row*16+:16];

    for (genvar col = 0; col < ARRAY_N; col++) begin : g_col
      fsh_ia_pe u_pe (
          .clk          (clk),
          .left_pe_row  (pe_row[row][col]),
          .left_pe_load (pe_load[row][col]),
          .top_pe_col   (pe_col[row][col]),
          .pe_right_row (pe_row[row][col+1]),
          .pe_right_load(pe_load[row][col+1]),
          .pe_bottom_col(pe_col[row+1][col]),
          .pe_comb_sum  (pe_comb_sum[col][row*32+:32])
      );
    end
  end

  // Drain tokens, one column per cycle
  logic [ARRAY_N-1:0] array_comb_drain;

  assign array_comb_drain[0] = feed_comb_drain;

  if (ARRAY_N > 1) begin : g_drain_chain
    logic [ARRAY_N-1:1] array_drain_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        array_drain_q <= '0;
      end else begin
        array_drain_q <= array_comb_drain[ARRAY_N-2:0];
      end
    end

    assign array_comb_drain[ARRAY_N-1:1] = array_drain_q;
  end

  for (genvar col = 0; col < ARRAY_N; col++) begin : g_comb
    fsh_ia_comb #(
        .ARRAY_N(ARRAY_N),
        .COLUMN (col)
    ) u_comb (
        .clk             (clk),
        .rst_n           (rst_n),
        .array_comb_drain(array_comb_drain[col]),
        .pe_comb_sum     (pe_comb_sum[col]),
        .comb_out_result (comb_out_result[col*32+:32])
    );
  end

  // Row 0 of a tile leaves the combiners COMB_DEPTH cycles after the last
  // column's token
  logic [COMB_DEPTH-1:0] comb_out_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_out_start_q <= '0;
    end else begin
      comb_out_start_q <= {comb_out_start_q[COMB_DEPTH-2:0], array_comb_drain[ARRAY_N-1]};
    end
  end

  assign comb_out_start = comb_out_start_q[COMB_DEPTH-1];

  fsh_ia_out #(
      .ARRAY_N    (ARRAY_N),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_out (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .seq_out_tile_valid       (seq_out_tile_valid),
      .seq_out_tile_row         (seq_out_tile_row),
      .seq_out_tile_col         (seq_out_tile_col),
      .seq_out_tile_diag        (seq_out_tile_diag),
      .seq_out_tile_last_feature(seq_out_tile_last_feature),
      .seq_out_tile_last        (seq_out_tile_last),
      .feed_out_stat_valid      (feed_out_stat_valid),
      .feed_out_stat            (feed_out_stat),
      .comb_out_start           (comb_out_start),
      .comb_out_result          (comb_out_result),
      .ia_flat_row_valid        (ia_flat_row_valid),
      .ia_flat_row_feature      (ia_flat_row_feature),
      .ia_flat_row_col          (ia_flat_row_col),
      .ia_flat_row_mask         (ia_flat_row_mask),
      .ia_flat_row_data         (ia_flat_row_data),
      .ia_flat_done_valid       (ia_flat_done_valid),
      .ia_flat_done             (ia_flat_done)
  );

endmodule
