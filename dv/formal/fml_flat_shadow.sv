// Output slot shadow

module fml_flat_shadow
  import fsh_pkg::*;
  import fml_pkg::*;
#(
    parameter  int ARRAY_N   = DEFAULT_ARRAY_N,
    parameter  int D_MAX     = DEFAULT_D_MAX,
    parameter  int F_MAX     = DEFAULT_F_MAX,
    localparam int SLOTS     = 2,
    localparam int LINE_W    = $clog2(OUT_SLOT_WORDS / OUT_LANES),
    localparam int POSITIONS = D_MAX + F_MAX * (F_MAX - 1) / 2,
    localparam int POS_W     = $clog2(OUT_SLOT_WORDS) + 1,
    localparam int LAT_W     = $clog2(fml_lat_max(ARRAY_N, D_MAX, F_MAX) + 2),
    localparam int BEATS_W   = OUT_BEAT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Sample starts and stream starts
    input logic    spad_ia_start_valid,
    input sample_t spad_ia_start,
    input logic    ia_flat_start_valid,

    // Output buffer writes of both slots
    input logic [SLOTS-1:0][OUT_LANES-1:0]             buffer_write,
    input logic [SLOTS-1:0][OUT_LANES-1:0][LINE_W-1:0] buffer_line,

    // Writer side
    input logic                      flat_ow_sample_valid,
    input logic                      ow_flat_sample_ready,
    input osample_t                  flat_ow_sample,
    input logic                      ow_flat_rd_valid,
    input logic                      ow_flat_rd_slot,
    input logic     [OUT_BEAT_W-1:0] ow_flat_rd_beat,
    input logic                      flat_ow_rd_valid,
    input logic                      ow_flat_free_valid,
    input logic                      ow_flat_free_slot,

    // Slot records
    output logic [SLOTS-1:0][           1:0] slot_state,
    output logic [SLOTS-1:0][FEAT_CNT_W-1:0] slot_features,
    output logic [SLOTS-1:0][     POS_W-1:0] slot_dim,
    output logic [SLOTS-1:0]                 slot_dense_first,
    output logic [SLOTS-1:0]                 slot_out_bf16,
    output logic [SLOTS-1:0][     POS_W-1:0] slot_first_pair,
    output logic [SLOTS-1:0][     POS_W-1:0] slot_elems,
    output logic [SLOTS-1:0][     LAT_W-1:0] slot_elapsed,
    output logic [SLOTS-1:0][     LAT_W-1:0] slot_latency,
    output logic [SLOTS-1:0][   BEATS_W-1:0] slot_beats,
    output logic [SLOTS-1:0][   BEATS_W-1:0] slot_beats_asked,
    output logic [SLOTS-1:0][   BEATS_W-1:0] slot_beats_back,

    // Order pointers
    output logic start_slot,
    output logic row_slot,
    output logic dense_slot,
    output logic handover_slot,

    // Write bookkeeping of the current cycle
    output logic [SLOTS-1:0] write_twice,
    output logic [SLOTS-1:0] write_outside,
    output logic [SLOTS-1:0] write_idle,
    output logic [SLOTS-1:0] pairs_done,
    output logic [SLOTS-1:0] row_done,
    output logic             read_slot
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FILLING = 2'd1;
  localparam logic [1:0] SLOT_FULL = 2'd2;
  localparam logic [1:0] SLOT_HANDED = 2'd3;
  localparam int LANE_W = $clog2(OUT_LANES);

  localparam int DIMS = D_MAX / DIM_STEP;

  typedef logic [F_MAX:0][POS_W-1:0] pairs_t;
  typedef logic [F_MAX:0][DIMS-1:0][LAT_W-1:0] latency_t;

  // Pairs of F features
  function automatic pairs_t pairs_table();
    pairs_t values;
    for (int features = 0; features <= F_MAX; features++) begin
      values[features] = POS_W'(features * (features - 1) / 2);
    end
    return values;
  endfunction

  // Interaction latency L(F, D)
  function automatic latency_t latency_table();
    latency_t values;
    values = '0;
    for (int features = 2; features <= F_MAX; features++) begin
      int groups;
      int tiles;
      groups = (features + ARRAY_N - 1) / ARRAY_N;
      tiles  = groups * (groups + 1) / 2 - ((features % ARRAY_N == 1) ? 1 : 0);
      for (int dim = 0; dim < DIMS; dim++) begin
        values[features][dim] = LAT_W'(tiles * (dim + 1) * DIM_STEP + (features - 2) % ARRAY_N +
                                       fml_latency_k(ARRAY_N));
      end
    end
    return values;
  endfunction

  localparam pairs_t PAIRS = pairs_table();
  localparam latency_t LATENCY = latency_table();

  fsh_spec_k_check #(
      .ARRAY_N(ARRAY_N),
      .NAME   ("fml_flat_shadow")
  ) u_spec_k_check ();

  // Beats of a row, FP32 or BF16
  function automatic logic [BEATS_W-1:0] row_beats(logic [POS_W-1:0] elems, logic out_bf16);
    if (out_bf16) return BEATS_W'((int'(elems) + 2 * OUT_LANES - 1) >> (LANE_W + 1));
    return BEATS_W'((int'(elems) + OUT_LANES - 1) >> LANE_W);
  endfunction

  logic [SLOTS-1:0][POSITIONS-1:0] written_q;
  logic [SLOTS-1:0][POSITIONS-1:0] written_d;
  logic [SLOTS-1:0][POSITIONS-1:0] pair_span;
  logic [SLOTS-1:0][POSITIONS-1:0] row_span;
  logic [SLOTS-1:0][1:0] state_q;
  logic [SLOTS-1:0][FEAT_CNT_W-1:0] features_q;
  logic [SLOTS-1:0][POS_W-1:0] dim_q;
  logic [SLOTS-1:0][DIM_W-1:0] dim_index_q;
  logic [SLOTS-1:0] dense_first_q;
  logic [SLOTS-1:0] out_bf16_q;
  logic [SLOTS-1:0][LAT_W-1:0] elapsed_q;
  logic [SLOTS-1:0][BEATS_W-1:0] beats_asked_q;
  logic [SLOTS-1:0][BEATS_W-1:0] beats_back_q;
  logic start_slot_q;
  logic row_slot_q;
  logic stream_slot_q;
  logic stream_seen_q;
  logic handover_slot_q;
  logic [FLAT_RD_LAT-1:0] read_slot_q;
  logic handover_fire;
  logic [FEAT_CNT_W-1:0] start_features;
  logic [POS_W-1:0] start_dim;

  assign handover_fire = flat_ow_sample_valid && ow_flat_sample_ready;
  assign start_features = FEAT_CNT_W'(spad_ia_start.meta.last_feature) + FEAT_CNT_W'(1);
  assign start_dim = POS_W'(dim_value(spad_ia_start.meta.dim));

  // Derive the row layout of each slot
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_state[slot] = state_q[slot];
      slot_features[slot] = features_q[slot];
      slot_dim[slot] = dim_q[slot];
      slot_dense_first[slot] = dense_first_q[slot];
      slot_out_bf16[slot] = out_bf16_q[slot];
      slot_first_pair[slot] = dense_first_q[slot] ? dim_q[slot] : '0;
      slot_elems[slot] = slot_first_pair[slot] + PAIRS[features_q[slot]];
      slot_elapsed[slot] = elapsed_q[slot];
      slot_latency[slot] = LATENCY[features_q[slot]][dim_index_q[slot]];
      slot_beats[slot] = row_beats(slot_elems[slot], out_bf16_q[slot]);
      slot_beats_asked[slot] = beats_asked_q[slot];
      slot_beats_back[slot] = beats_back_q[slot];
      for (int pos = 0; pos < POSITIONS; pos++) begin
        row_span[slot][pos]  = POS_W'(pos) < slot_elems[slot];
        pair_span[slot][pos] = row_span[slot][pos] && POS_W'(pos) >= slot_first_pair[slot];
      end
    end
  end

  // Mark the positions written in this cycle
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      written_d[slot] = written_q[slot];
      write_twice[slot] = 1'b0;
      write_outside[slot] = 1'b0;
      write_idle[slot] = 1'b0;
      for (int lane = 0; lane < OUT_LANES; lane++) begin
        if (buffer_write[slot][lane]) begin
          automatic logic [POS_W-1:0] pos = {buffer_line[slot][lane], LANE_W'(lane)};
          if (state_q[slot] != SLOT_FILLING) write_idle[slot] = 1'b1;
          if (pos >= slot_elems[slot]) begin
            write_outside[slot] = 1'b1;
          end else if (written_q[slot][pos]) begin
            write_twice[slot] = 1'b1;
          end else begin
            written_d[slot][pos] = 1'b1;
          end
        end
      end
      pairs_done[slot] = (written_d[slot] & pair_span[slot]) == pair_span[slot];
      row_done[slot]   = state_q[slot] == SLOT_FILLING && written_d[slot] == row_span[slot];
    end
  end

  // Slot life: free, filling, full, handed over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      written_q <= '0;
      elapsed_q <= '0;
      beats_asked_q <= '0;
      beats_back_q <= '0;
      start_slot_q <= 1'b0;
      row_slot_q <= 1'b0;
      stream_slot_q <= 1'b0;
      stream_seen_q <= 1'b0;
      handover_slot_q <= 1'b0;
      read_slot_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        written_q[slot] <= written_d[slot];
        if (state_q[slot] == SLOT_FILLING && elapsed_q[slot] != '1) begin
          elapsed_q[slot] <= elapsed_q[slot] + LAT_W'(1);
        end
        if (row_done[slot]) begin
          state_q[slot] <= SLOT_FULL;
        end
      end

      if (spad_ia_start_valid) begin
        state_q[start_slot_q] <= SLOT_FILLING;
        written_q[start_slot_q] <= '0;
        elapsed_q[start_slot_q] <= LAT_W'(1);
        beats_asked_q[start_slot_q] <= '0;
        beats_back_q[start_slot_q] <= '0;
        start_slot_q <= !start_slot_q;
      end

      if (state_q[row_slot_q] == SLOT_FILLING && pairs_done[row_slot_q]) begin
        row_slot_q <= !row_slot_q;
      end

      if (ia_flat_start_valid) begin
        stream_slot_q <= dense_slot;
        stream_seen_q <= 1'b1;
      end

      if (handover_fire) begin
        state_q[flat_ow_sample.slot] <= SLOT_HANDED;
        handover_slot_q <= !handover_slot_q;
      end

      if (ow_flat_rd_valid) begin
        beats_asked_q[ow_flat_rd_slot] <= beats_asked_q[ow_flat_rd_slot] + BEATS_W'(1);
      end
      read_slot_q <= {read_slot_q[FLAT_RD_LAT-2:0], ow_flat_rd_slot};
      if (flat_ow_rd_valid) begin
        beats_back_q[read_slot] <= beats_back_q[read_slot] + BEATS_W'(1);
      end

      if (ow_flat_free_valid) begin
        state_q[ow_flat_free_slot] <= SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (spad_ia_start_valid) begin
      features_q[start_slot_q] <= start_features;
      dim_q[start_slot_q] <= start_dim;
      dim_index_q[start_slot_q] <= spad_ia_start.meta.dim;
      dense_first_q[start_slot_q] <= spad_ia_start.meta.dense_first;
      out_bf16_q[start_slot_q] <= spad_ia_start.meta.out_bf16;
    end
  end

  // Dense elements follow the latest stream start
  assign dense_slot = ia_flat_start_valid ? (stream_seen_q ? !stream_slot_q : 1'b0) : stream_slot_q;
  assign start_slot = start_slot_q;
  assign row_slot = row_slot_q;
  assign handover_slot = handover_slot_q;
  assign read_slot = read_slot_q[FLAT_RD_LAT-1];

endmodule
