// Interaction tile row output

module fsh_ia_out
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Tile descriptors in visit order
    input logic              seq_out_tile_valid,
    input logic [FEAT_W-1:0] seq_out_tile_row,
    input logic [FEAT_W-1:0] seq_out_tile_col,
    input logic              seq_out_tile_diag,
    input logic [FEAT_W-1:0] seq_out_tile_last_feature,
    input logic              seq_out_tile_last,

    // Sample status in sample order
    input logic   feed_out_stat_valid,
    input sstat_t feed_out_stat,

    // Tile results, row 0 in the cycle after the start
    input logic                  comb_out_start,
    input logic [ARRAY_N*32-1:0] comb_out_result,

    // Flatten unit
    output logic                    ia_flat_row_valid,
    output logic   [    FEAT_W-1:0] ia_flat_row_feature,
    output logic   [    FEAT_W-1:0] ia_flat_row_col,
    output logic   [   ARRAY_N-1:0] ia_flat_row_mask,
    output logic   [ARRAY_N*32-1:0] ia_flat_row_data,
    output logic                    ia_flat_done_valid,
    output sstat_t                  ia_flat_done
);

  localparam int ROW_W = (ARRAY_N > 1) ? $clog2(ARRAY_N) : 1;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [FEAT_W-1:0] row;
    logic [FEAT_W-1:0] col;
    logic              diag;
    logic [FEAT_W-1:0] last_feature;
    logic              last;
  } tile_t;

  // Tiles and samples waiting for their results
  tile_t tile_push;
  tile_t tile_head;
  sstat_t stat_head;
  logic row_done;

  // The bound checker reads the queue handshakes
  /* verilator lint_off UNUSEDSIGNAL */
  logic tile_push_ready;
  logic tile_head_valid;
  logic [LEVEL_W-1:0] tile_level;
  logic stat_push_ready;
  logic stat_head_valid;
  logic [LEVEL_W-1:0] stat_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tile_push.row = seq_out_tile_row;
  assign tile_push.col = seq_out_tile_col;
  assign tile_push.diag = seq_out_tile_diag;
  assign tile_push.last_feature = seq_out_tile_last_feature;
  assign tile_push.last = seq_out_tile_last;

  fsh_fifo #(
      .WIDTH($bits(tile_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_tile_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seq_out_tile_valid),
      .push_ready(tile_push_ready),
      .push_data (tile_push),
      .pop_valid (tile_head_valid),
      .pop_ready (comb_out_start),
      .pop_data  (tile_head),
      .level     (tile_level)
  );

  fsh_fifo #(
      .WIDTH($bits(sstat_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_stat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(feed_out_stat_valid),
      .push_ready(stat_push_ready),
      .push_data (feed_out_stat),
      .pop_valid (stat_head_valid),
      .pop_ready (row_done),
      .pop_data  (stat_head),
      .level     (stat_level)
  );

  // Current tile
  logic out_active_q;
  logic [ROW_W-1:0] out_row_q;
  logic [FEAT_W-1:0] out_tile_row_q;
  logic [FEAT_W-1:0] out_tile_col_q;
  logic out_tile_diag_q;
  logic out_tile_last_q;
  logic [ARRAY_N-1:0] out_col_ok_q;
  logic [ROW_W-1:0] out_last_row_q;
  logic [ARRAY_N-1:0] row_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_row_q    <= '0;
    end else if (comb_out_start) begin
      out_active_q <= 1'b1;
      out_row_q    <= '0;
    end else if (out_active_q) begin
      out_active_q <= out_row_q != ROW_W'(ARRAY_N - 1);
      out_row_q    <= out_row_q + ROW_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (comb_out_start) begin
      out_tile_row_q  <= tile_head.row;
      out_tile_col_q  <= tile_head.col;
      out_tile_diag_q <= tile_head.diag;
      out_tile_last_q <= tile_head.last;
      out_last_row_q  <= ROW_W'(tile_head.last_feature - FEAT_W'(1));
      for (int col = 0; col < ARRAY_N; col++) begin
        out_col_ok_q[col] <= tile_head.col + FEAT_W'(col) <= tile_head.last_feature;
      end
    end
  end

  // Keep pairs i < j < F
  always_comb begin
    for (int col = 0; col < ARRAY_N; col++) begin
      row_mask[col] = out_col_ok_q[col] && (!out_tile_diag_q || col > int'(out_row_q));
    end
  end

  // The sample's last pair is in row (F - 2) mod N of its last tile
  assign row_done = out_active_q && out_tile_last_q && out_row_q == out_last_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ia_flat_row_valid  <= 1'b0;
      ia_flat_done_valid <= 1'b0;
    end else begin
      ia_flat_row_valid  <= out_active_q && row_mask != '0;
      ia_flat_done_valid <= row_done;
    end
  end

  always_ff @(posedge clk) begin
    if (out_active_q) begin
      ia_flat_row_feature <= out_tile_row_q + FEAT_W'(out_row_q);
      ia_flat_row_col     <= out_tile_col_q;
      ia_flat_row_mask    <= row_mask;
      ia_flat_row_data    <= comb_out_result;
    end
    if (row_done) begin
      ia_flat_done <= stat_head;
    end
  end

endmodule
