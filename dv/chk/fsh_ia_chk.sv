// Interaction array checker

module fsh_ia_chk
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N
) (
    input logic clk,
    input logic rst_n,

    input logic                     spad_ia_start_valid,
    input logic                     ia_spad_start_ready,
    input logic                     ia_spad_rd_valid,
    input logic [       FEAT_W-1:0] ia_spad_rd_feature,
    input logic [      ARRAY_N-1:0] ia_spad_rd_mask,
    input logic                     spad_ia_rd_valid,
    input logic [POOL_LANES*16-1:0] spad_ia_rd_data,
    input logic [      ARRAY_N-1:0] spad_ia_rd_ue,
    input logic                     ia_spad_release,
    input logic                     ia_flat_start_valid,
    input logic                     ia_flat_row_valid,
    input logic [       FEAT_W-1:0] ia_flat_row_feature,
    input logic [       FEAT_W-1:0] ia_flat_row_col,
    input logic [      ARRAY_N-1:0] ia_flat_row_mask,
    input logic                     ia_flat_dense_valid,
    input logic [              7:0] ia_flat_dense_index,
    input logic                     ia_flat_done_valid,

    // Output queues
    input logic tile_push_valid,
    input logic tile_push_ready,
    input logic tile_pop,
    input logic tile_head_valid,
    input logic stat_push_valid,
    input logic stat_push_ready,
    input logic stat_pop,
    input logic stat_head_valid,

    input sample_t spad_ia_start
);

  localparam int CHUNK_ELEMS = POOL_LANES / ARRAY_N;

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |->
      !ia_spad_start_ready && !ia_spad_rd_valid && !ia_spad_release && !ia_flat_start_valid &&
      !ia_flat_row_valid && !ia_flat_dense_valid && !ia_flat_done_valid)
  else $error("fsh_ia_chk: valid or ready set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reads settle SPAD_RD_LAT cycles after reset
  int settle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 0;
    else if (settle < SPAD_RD_LAT) settle <= settle + 1;
  end

  // Start gate
  a_start_gated :
  assert property (spad_ia_start_valid |-> ia_spad_start_ready)
  else $error("fsh_ia_chk: start presented while the gate is closed");

  a_gate_closes :
  assert property (spad_ia_start_valid |=> !ia_spad_start_ready)
  else $error("fsh_ia_chk: gate open in the cycle after a start");

  // Read requests and their fixed-latency responses
  logic [ARRAY_N-1:0] mask_delay[SPAD_RD_LAT];
  logic [ARRAY_N-1:0] masked_lanes;
  logic [ARRAY_N-1:0] dirty_lanes;

  always @(posedge clk) begin
    mask_delay[0] <= ia_spad_rd_mask;
    for (int stage = 1; stage < SPAD_RD_LAT; stage++) mask_delay[stage] <= mask_delay[stage-1];
  end

  assign masked_lanes = ~mask_delay[SPAD_RD_LAT-1];

  always_comb begin
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      dirty_lanes[lane] = masked_lanes[lane] &&
          (spad_ia_rd_ue[lane] || spad_ia_rd_data[lane*CHUNK_ELEMS*16+:CHUNK_ELEMS*16] != '0);
    end
  end

  a_read_group :
  assert property (ia_spad_rd_valid |->
      ia_spad_rd_feature % FEAT_W'(ARRAY_N) == '0 && ia_spad_rd_mask[0] &&
      (ia_spad_rd_mask & (ia_spad_rd_mask + ARRAY_N'(1))) == '0)
  else $error("fsh_ia_chk: read of feature %0d with mask %b", ia_spad_rd_feature, ia_spad_rd_mask);

  a_read_latency :
  assert property (settle == SPAD_RD_LAT |-> spad_ia_rd_valid == $past(
      ia_spad_rd_valid, SPAD_RD_LAT
  ))
  else $error("fsh_ia_chk: read response not %0d cycles after its request", SPAD_RD_LAT);

  a_read_masked_zero :
  assert property (settle == SPAD_RD_LAT && spad_ia_rd_valid |-> dirty_lanes == '0)
  else $error("fsh_ia_chk: masked lanes %b returned data or an error", dirty_lanes);

  // Tile rows
  logic [ARRAY_N-1:0] mask_allowed;

  always_comb begin
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      mask_allowed[lane] = 7'(ia_flat_row_feature) < 7'(ia_flat_row_col) + 7'(lane);
    end
  end

  a_row_mask :
  assert property (ia_flat_row_valid |->
      ia_flat_row_mask != '0 && (ia_flat_row_mask & ~mask_allowed) == '0 &&
      ia_flat_row_col % FEAT_W'(ARRAY_N) == '0)
  else
    $error(
        "fsh_ia_chk: row %0d at column %0d with mask %b",
        ia_flat_row_feature,
        ia_flat_row_col,
        ia_flat_row_mask
    );

  a_done_with_row :
  assert property (ia_flat_done_valid |-> ia_flat_row_valid)
  else $error("fsh_ia_chk: done without a tile row");

  a_dense_order :
  assert property (ia_flat_dense_valid && ia_flat_dense_index != '0 |-> $past(
      ia_flat_dense_valid
  ) && ia_flat_dense_index == $past(
      ia_flat_dense_index
  ) + 8'd1)
  else $error("fsh_ia_chk: dense index %0d out of order", ia_flat_dense_index);

  a_dense_start :
  assert property (ia_flat_start_valid |-> ia_flat_dense_valid && ia_flat_dense_index == '0)
  else $error("fsh_ia_chk: sample start without dense element 0");

  // Output queues never overflow or run dry
  a_tile_push :
  assert property (tile_push_valid |-> tile_push_ready)
  else $error("fsh_ia_chk: tile queue full");

  a_tile_pop :
  assert property (tile_pop |-> tile_head_valid)
  else $error("fsh_ia_chk: tile results without a tile");

  a_stat_push :
  assert property (stat_push_valid |-> stat_push_ready)
  else $error("fsh_ia_chk: status queue full");

  a_stat_pop :
  assert property (stat_pop |-> stat_head_valid)
  else $error("fsh_ia_chk: sample done without its status");

  // Cover points
  int start_features;

  assign start_features = int'(spad_ia_start.meta.last_feature) + 1;

  c_ia_start_f2 :
  cover property (spad_ia_start_valid && start_features == 2);

  c_ia_start_f_mod_n_1 :
  cover property (spad_ia_start_valid && start_features > ARRAY_N && start_features % ARRAY_N == 1);

  c_ia_start_f_not_multiple :
  cover property (spad_ia_start_valid && start_features > ARRAY_N && start_features % ARRAY_N > 1);

  c_ia_rd_masked :
  cover property (ia_spad_rd_valid && ia_spad_rd_mask != '1);

endmodule

bind fsh_ia fsh_ia_chk #(
    .ARRAY_N(ARRAY_N)
) u_fsh_ia_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .spad_ia_start_valid(spad_ia_start_valid),
    .ia_spad_start_ready(ia_spad_start_ready),
    .ia_spad_rd_valid   (ia_spad_rd_valid),
    .ia_spad_rd_feature (ia_spad_rd_feature),
    .ia_spad_rd_mask    (ia_spad_rd_mask),
    .spad_ia_rd_valid   (spad_ia_rd_valid),
    .spad_ia_rd_data    (spad_ia_rd_data),
    .spad_ia_rd_ue      (spad_ia_rd_ue),
    .ia_spad_release    (ia_spad_release),
    .ia_flat_start_valid(ia_flat_start_valid),
    .ia_flat_row_valid  (ia_flat_row_valid),
    .ia_flat_row_feature(ia_flat_row_feature),
    .ia_flat_row_col    (ia_flat_row_col),
    .ia_flat_row_mask   (ia_flat_row_mask),
    .ia_flat_dense_valid(ia_flat_dense_valid),
    .ia_flat_dense_index(ia_flat_dense_index),
    .ia_flat_done_valid (ia_flat_done_valid),
    .tile_push_valid    (u_out.seq_out_tile_valid),
    .tile_push_ready    (u_out.tile_push_ready),
    .tile_pop           (u_out.comb_out_start),
    .tile_head_valid    (u_out.tile_head_valid),
    .stat_push_valid    (u_out.feed_out_stat_valid),
    .stat_push_ready    (u_out.stat_push_ready),
    .stat_pop           (u_out.row_done),
    .stat_head_valid    (u_out.stat_head_valid),
    .spad_ia_start      (spad_ia_start)
);
