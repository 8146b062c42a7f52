// Interaction array timing model

module fml_ia_model
  import fsh_pkg::*;
  import fml_pkg::*;
#(
    parameter  int ARRAY_N = DEFAULT_ARRAY_N,
    parameter  int D_MAX   = DEFAULT_D_MAX,
    parameter  int F_MAX   = DEFAULT_F_MAX,
    localparam int ENTRIES = fml_entries(ARRAY_N),
    localparam int ENTRY_W = $clog2(ENTRIES),
    localparam int GROUPS  = (F_MAX + ARRAY_N - 1) / ARRAY_N,
    localparam int LAT_W   = $clog2(fml_lat_max(ARRAY_N, D_MAX, F_MAX) + 2)
) (
    input logic clk,
    input logic rst_n,

    input logic    start_valid,
    input sample_t start,

    // Expected outputs of the array
    output logic               gate,
    output logic               stream_start,
    output logic               dense_valid,
    output logic [        7:0] dense_index,
    output logic               row_valid,
    output logic [ FEAT_W-1:0] row_feature,
    output logic [ FEAT_W-1:0] row_col,
    output logic [ARRAY_N-1:0] row_mask,
    output logic               done,
    output logic               overlap,

    // Samples in flight, oldest first from the entry after latest. The
    // cycle count goes on after a sample has left and stops at all ones.
    output logic [ENTRIES-1:0]             entry_busy,
    output logic [ENTRIES-1:0][ LAT_W-1:0] entry_elapsed,
    output logic [ENTRIES-1:0][FEAT_W-1:0] entry_last_feature,
    output logic [ENTRIES-1:0][ DIM_W-1:0] entry_dim,
    output logic [ENTRY_W-1:0]             latest,
    output logic                           start_seen,
    output logic                           settled,
    output logic                           started
);

  // Sample start to the stream start and dense element 0
  localparam int STREAM_AT = IA_START_DELAY + IA_RD_REQ_STAGES + SPAD_RD_LAT +
      IA_RD_CAPTURE_STAGES + IA_COL_READ_OFFSET + IA_FEED_STAGES;

  // Sample start to row 0 of tile 0, less D
  localparam int ROW_AT = fml_latency_k(ARRAY_N) - FLAT_WR_DELAY;

  fsh_spec_k_check #(
      .ARRAY_N(ARRAY_N),
      .NAME   ("fml_ia_model")
  ) u_spec_k_check ();

  `include "fml_ia_time.svh"

  logic [ENTRIES-1:0] busy_q;
  logic [ENTRIES-1:0][LAT_W-1:0] elapsed_q;
  logic [ENTRIES-1:0][FEAT_W-1:0] last_feature_q;
  logic [ENTRIES-1:0][DIM_W-1:0] dim_q;
  logic [ENTRY_W-1:0] latest_q;
  logic start_seen_q;
  logic settled_q;
  logic started_q;

  // Samples in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
      elapsed_q <= '0;
      latest_q <= '0;
      start_seen_q <= 1'b0;
      settled_q <= 1'b0;
      started_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      started_q <= start_valid;
      for (int index = 0; index < ENTRIES; index++) begin
        if (elapsed_q[index] != '0 && elapsed_q[index] != '1) begin
          elapsed_q[index] <= elapsed_q[index] + LAT_W'(1);
        end
        if (busy_q[index]) begin
          if (int'(elapsed_q[index]) >= fml_busy_end(last_feature_q[index], dim_q[index])) begin
            busy_q[index] <= 1'b0;
          end
        end
      end
      if (start_valid) begin
        automatic logic [ENTRY_W-1:0] next = start_seen_q ? latest_q + ENTRY_W'(1) : '0;
        busy_q[next] <= 1'b1;
        elapsed_q[next] <= LAT_W'(1);
        latest_q <= next;
        start_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      last_feature_q[start_seen_q?latest_q+ENTRY_W'(1) : '0] <= start.meta.last_feature;
      dim_q[start_seen_q?latest_q+ENTRY_W'(1) : '0] <= D_MAX == DIM_STEP ? '0 : start.meta.dim;
    end
  end

  // Gate: open once the latest sample is in its last sequencer cycle
  always_comb begin
    gate = settled_q && !started_q;
    if (start_seen_q) begin
      gate = gate && int'(elapsed_q[latest_q]) >=
          fml_tiles(last_feature_q[latest_q]) * fml_dim(dim_q[latest_q]);
    end
  end

  // Stream start and dense copy
  always_comb begin
    stream_start = 1'b0;
    dense_valid  = 1'b0;
    dense_index  = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (busy_q[index] && int'(elapsed_q[index]) >= STREAM_AT &&
          int'(elapsed_q[index]) < STREAM_AT + fml_dim(
              dim_q[index]
          )) begin
        dense_valid  = 1'b1;
        dense_index  = 8'(int'(elapsed_q[index]) - STREAM_AT);
        stream_start = int'(elapsed_q[index]) == STREAM_AT;
      end
    end
  end

  // Tile rows: row r of tile t leaves (t + 1) D + r + ROW_AT cycles after the start
  always_comb begin
    row_valid = 1'b0;
    row_feature = '0;
    row_col = '0;
    row_mask = '0;
    done = 1'b0;
    overlap = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      automatic fml_row_t row;
      row = fml_row(last_feature_q[index], dim_q[index],
                    int'(elapsed_q[index]) - ROW_AT - fml_dim(dim_q[index]));
      if (busy_q[index] && row.valid) begin
        overlap = overlap || row_valid;
        row_valid = 1'b1;
        row_feature = row.feature;
        row_col = row.col;
        row_mask = ARRAY_N'(row.mask);
        done = row.last;
      end
    end
  end

  assign entry_busy = busy_q;
  assign entry_elapsed = elapsed_q;
  assign entry_last_feature = last_feature_q;
  assign entry_dim = dim_q;
  assign latest = latest_q;
  assign start_seen = start_seen_q;
  assign settled = settled_q;
  assign started = started_q;

endmodule
