// Interaction tile sequencer

module fsh_ia_seq
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int D_MAX = DEFAULT_D_MAX,
    localparam int STEP_W = $clog2(D_MAX),
    localparam int CHUNK_IDX_W = ((D_MAX * ARRAY_N + 63) / 64 > 1) ? $clog2(
        (D_MAX * ARRAY_N + 63) / 64
    ) : 1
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

    // Read attributes, aligned with the read
    output logic seq_feed_rd_col,
    output logic seq_feed_rd_diag,
    output logic seq_feed_rd_first,
    output logic seq_feed_rd_last,

    // Stream control, one cycle behind the sequencer
    output logic                 seq_feed_valid,
    output logic    [STEP_W-1:0] seq_feed_step,
    output logic                 seq_feed_first_tile,
    output logic                 seq_feed_sample_first,
    output logic                 seq_feed_load,
    output logic                 seq_feed_drain,
    output sample_t              seq_feed_sample,

    // Tile descriptor, in the tile's first stream cycle
    output logic              seq_out_tile_valid,
    output logic [FEAT_W-1:0] seq_out_tile_row,
    output logic [FEAT_W-1:0] seq_out_tile_col,
    output logic              seq_out_tile_diag,
    output logic [FEAT_W-1:0] seq_out_tile_last_feature,
    output logic              seq_out_tile_last
);

  localparam int CHUNK_ELEMS = POOL_LANES / ARRAY_N;
  localparam int CHUNK_SHIFT = $clog2(CHUNK_ELEMS);
  localparam int WIDE_W = STEP_W + CHUNK_SHIFT + 1;
  localparam int LOAD_STEPS = FP_ADD_STAGES;
  localparam logic [FEAT_W-1:0] GROUP = FEAT_W'(ARRAY_N);
  localparam logic [FEAT_W-1:0] GROUP_MASK = ~(GROUP - FEAT_W'(1));

  if (!(ARRAY_N inside {2, 8, 16})) begin : g_array_check
    $error("fsh_ia_seq: ARRAY_N %0d is not supported", ARRAY_N);
  end

  // Sample configuration
  sample_t seq_sample_q;
  logic [FEAT_W-1:0] seq_last_feature_q;
  logic [FEAT_W-1:0] seq_last_row_q;
  logic [FEAT_W-1:0] seq_last_col_q;
  logic [STEP_W-1:0] seq_step_last_q;
  logic [STEP_W-1:0] seq_step_drain_q;
  logic [CHUNK_IDX_W-1:0] seq_chunk_last_q;

  // Walk state
  logic seq_active_q;
  logic [STEP_W-1:0] seq_step_q;
  logic [FEAT_W-1:0] seq_row_q;
  logic [FEAT_W-1:0] seq_col_q;
  logic seq_first_tile_q;
  logic seq_last_tile_q;
  logic seq_ready_q;

  logic start_fire;
  logic [FEAT_W-1:0] start_last_feature;
  logic [FEAT_W-1:0] start_last_col;
  logic [FEAT_W-1:0] start_last_row;
  logic [STEP_W-1:0] start_step_last;
  logic tile_end;
  logic sample_end;
  logic diag;
  logic [FEAT_W-1:0] next_row;
  logic [FEAT_W-1:0] next_col;
  logic next_last_tile;
  logic ready_d;
  logic [CHUNK_SHIFT-1:0] phase;
  logic [CHUNK_IDX_W-1:0] chunk;
  logic [WIDE_W-1:0] step_wide;
  logic [ARRAY_N-1:0] row_mask;
  logic [ARRAY_N-1:0] col_mask;
  logic rd_row;
  logic rd_col;

  assign start_fire = spad_ia_start_valid && seq_ready_q;

  // Decode the start token
  assign start_last_feature = spad_ia_start.meta.last_feature;
  assign start_last_col = start_last_feature & GROUP_MASK;
  assign start_last_row = ((start_last_feature & ~GROUP_MASK) == '0) ?
      start_last_col - GROUP : start_last_col;
  assign start_step_last = STEP_W'({spad_ia_start.meta.dim, 4'hf});

  always_ff @(posedge clk) begin
    if (start_fire) begin
      seq_sample_q       <= spad_ia_start;
      seq_last_feature_q <= start_last_feature;
      seq_last_row_q     <= start_last_row;
      seq_last_col_q     <= start_last_col;
      seq_step_last_q    <= start_step_last;
      seq_step_drain_q   <= start_step_last - STEP_W'(LOAD_STEPS - 1);
      seq_chunk_last_q   <= CHUNK_IDX_W'(start_step_last >> CHUNK_SHIFT);
    end
  end

  // Next tile in row-major order of the upper triangle
  assign tile_end = seq_step_q == seq_step_last_q;
  assign sample_end = seq_active_q && tile_end && seq_last_tile_q;
  assign diag = seq_row_q == seq_col_q;

  always_comb begin
    if (seq_col_q == seq_last_col_q) begin
      next_row = seq_row_q + GROUP;
      next_col = seq_row_q + GROUP;
    end else begin
      next_row = seq_row_q;
      next_col = seq_col_q + GROUP;
    end
    next_last_tile = (next_row == seq_last_row_q) && (next_col == seq_last_col_q);
  end

  // The gate looks one cycle ahead, so a token accepted in the last cycle of
  // a sample starts the next sample without a gap.
  assign ready_d = !start_fire &&
      (!seq_active_q || sample_end ||
       (seq_last_tile_q && seq_step_q == seq_step_last_q - STEP_W'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_active_q     <= 1'b0;
      seq_step_q       <= '0;
      seq_row_q        <= '0;
      seq_col_q        <= '0;
      seq_first_tile_q <= 1'b0;
      seq_last_tile_q  <= 1'b0;
      seq_ready_q      <= 1'b0;
    end else begin
      seq_ready_q <= ready_d;
      if (start_fire) begin
        seq_active_q     <= 1'b1;
        seq_step_q       <= '0;
        seq_row_q        <= '0;
        seq_col_q        <= '0;
        seq_first_tile_q <= 1'b1;
        seq_last_tile_q  <= start_last_col == '0;
      end else if (sample_end) begin
        seq_active_q <= 1'b0;
      end else if (seq_active_q && tile_end) begin
        seq_step_q       <= '0;
        seq_row_q        <= next_row;
        seq_col_q        <= next_col;
        seq_first_tile_q <= 1'b0;
        seq_last_tile_q  <= next_last_tile;
      end else if (seq_active_q) begin
        seq_step_q <= seq_step_q + STEP_W'(1);
      end
    end
  end

  assign ia_spad_start_ready = seq_ready_q;

  // Read schedule: row group in chunk step 0, column group in step 1
  assign step_wide = WIDE_W'(seq_step_q);
  assign phase = step_wide[CHUNK_SHIFT-1:0];
  assign chunk = CHUNK_IDX_W'(step_wide >> CHUNK_SHIFT);
  assign rd_row = seq_active_q && phase == '0;
  assign rd_col = seq_active_q && phase == CHUNK_SHIFT'(1) && !diag;

  always_comb begin
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      row_mask[lane] = seq_row_q + FEAT_W'(lane) <= seq_last_feature_q;
      col_mask[lane] = seq_col_q + FEAT_W'(lane) <= seq_last_feature_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ia_spad_rd_valid   <= 1'b0;
      seq_feed_valid     <= 1'b0;
      seq_out_tile_valid <= 1'b0;
    end else begin
      ia_spad_rd_valid   <= rd_row || rd_col;
      seq_feed_valid     <= seq_active_q;
      seq_out_tile_valid <= seq_active_q && seq_step_q == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_row || rd_col) begin
      ia_spad_rd_slot    <= seq_sample_q.meta.serial[0];
      ia_spad_rd_feature <= rd_col ? seq_col_q : seq_row_q;
      ia_spad_rd_chunk   <= chunk;
      ia_spad_rd_mask    <= rd_col ? col_mask : row_mask;
      seq_feed_rd_col    <= rd_col;
      seq_feed_rd_diag   <= diag;
      seq_feed_rd_first  <= seq_first_tile_q && seq_step_q == '0;
      seq_feed_rd_last   <= seq_last_tile_q && chunk == seq_chunk_last_q && (diag || rd_col);
    end
  end

  // Stream control
  always_ff @(posedge clk) begin
    if (seq_active_q) begin
      seq_feed_step         <= seq_step_q;
      seq_feed_first_tile   <= seq_first_tile_q;
      seq_feed_sample_first <= seq_first_tile_q && seq_step_q == '0;
      seq_feed_load         <= seq_step_q < STEP_W'(LOAD_STEPS);
      seq_feed_drain        <= seq_step_q == seq_step_drain_q;
    end
  end

  assign seq_feed_sample = seq_sample_q;

  // Tile descriptor
  always_ff @(posedge clk) begin
    if (seq_active_q && seq_step_q == '0) begin
      seq_out_tile_row          <= seq_row_q;
      seq_out_tile_col          <= seq_col_q;
      seq_out_tile_diag         <= diag;
      seq_out_tile_last_feature <= seq_last_feature_q;
      seq_out_tile_last         <= seq_last_tile_q;
    end
  end

endmodule
