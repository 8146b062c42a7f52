// Output buffer proof harness

module fml_out_top
  import fsh_pkg::*;
  import fml_pkg::*;
#(
    parameter  int ARRAY_N    = 2,
    parameter  int D_MAX      = 16,
    parameter  int F_MAX      = 6,
    parameter  bit IA_MODEL   = 1'b1,
    localparam int CHUNK_BITS = 64 * 16
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the scratchpad
    input logic                    any_start,
    input logic   [    FEAT_W-1:0] any_last_feature,
    input logic   [     DIM_W-1:0] any_dim,
    input logic                    any_dense_first,
    input logic                    any_out_bf16,
    input sstat_t                  any_stat,
    input logic   [CHUNK_BITS-1:0] any_rd_data,
    input logic   [   ARRAY_N-1:0] any_rd_ue,

    // Free results and idle fields of the modelled array
    input logic    [ARRAY_N*32-1:0] any_row_data,
    input logic    [    FEAT_W-1:0] any_row_feature,
    input logic    [    FEAT_W-1:0] any_row_col,
    input logic    [   ARRAY_N-1:0] any_row_mask,
    input logic    [           7:0] any_dense_index,
    input logic    [          15:0] any_dense_data,
    input sample_t                  any_flat_start,
    input sstat_t                   any_done,

    // Free choices of the writer
    input logic any_take,
    input logic any_read,
    input logic any_free
);

  localparam int SLOTS = 2;
  localparam int BEATS_W = OUT_BEAT_W + 1;
  localparam int ELEMS_W = $clog2(OUT_SLOT_WORDS) + 1;

  typedef logic [F_MAX:0][ELEMS_W-1:0] pairs_t;

  // Pairs of F features
  function automatic pairs_t pairs_table();
    pairs_t values;
    for (int features = 0; features <= F_MAX; features++) begin
      values[features] = ELEMS_W'(features * (features - 1) / 2);
    end
    return values;
  endfunction

  localparam pairs_t PAIRS = pairs_table();

  logic spad_ia_start_valid;
  sample_t spad_ia_start;
  logic ia_spad_start_ready;
  logic flat_spad_slot_free;
  logic ia_spad_rd_valid;
  logic [ARRAY_N-1:0] ia_spad_rd_mask;
  logic spad_ia_rd_valid;
  logic [CHUNK_BITS-1:0] spad_ia_rd_data;
  logic [ARRAY_N-1:0] spad_ia_rd_ue;
  logic ia_flat_start_valid;
  sample_t ia_flat_start;
  logic ia_flat_row_valid;
  logic [FEAT_W-1:0] ia_flat_row_feature;
  logic [FEAT_W-1:0] ia_flat_row_col;
  logic [ARRAY_N-1:0] ia_flat_row_mask;
  logic [ARRAY_N*32-1:0] ia_flat_row_data;
  logic ia_flat_dense_valid;
  logic [7:0] ia_flat_dense_index;
  logic [15:0] ia_flat_dense_data;
  logic ia_flat_done_valid;
  sstat_t ia_flat_done;
  logic flat_ow_sample_valid;
  logic ow_flat_sample_ready;
  osample_t flat_ow_sample;
  logic ow_flat_rd_valid;
  logic ow_flat_rd_slot;
  logic [OUT_BEAT_W-1:0] ow_flat_rd_beat;
  logic flat_ow_rd_valid;
  logic [AXI_DATA_W-1:0] flat_ow_rd_data;
  logic ow_flat_free_valid;
  logic ow_flat_free_slot;

  fml_spad_stub #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_spad (
      .clk                (clk),
      .rst_n              (rst_n),
      .any_start          (any_start),
      .any_last_feature   (any_last_feature),
      .any_dim            (any_dim),
      .any_dense_first    (any_dense_first),
      .any_out_bf16       (any_out_bf16),
      .any_stat           (any_stat),
      .any_rd_data        (any_rd_data),
      .any_rd_ue          (any_rd_ue),
      .start_gate         (ia_spad_start_ready && flat_spad_slot_free),
      .spad_ia_start_valid(spad_ia_start_valid),
      .spad_ia_start      (spad_ia_start),
      .ia_spad_rd_valid   (ia_spad_rd_valid),
      .ia_spad_rd_mask    (ia_spad_rd_mask),
      .spad_ia_rd_valid   (spad_ia_rd_valid),
      .spad_ia_rd_data    (spad_ia_rd_data),
      .spad_ia_rd_ue      (spad_ia_rd_ue)
  );

  if (IA_MODEL) begin : g_model
    // The array as its proven schedule. Results, and fields that come
    // without their valid, are free.
    logic model_dense_valid;
    logic [7:0] model_dense_index;
    logic model_row_valid;
    logic [FEAT_W-1:0] model_row_feature;
    logic [FEAT_W-1:0] model_row_col;
    logic [ARRAY_N-1:0] model_row_mask;

    /* verilator lint_off PINCONNECTEMPTY */
    fml_ia_model #(
        .ARRAY_N(ARRAY_N),
        .D_MAX  (D_MAX),
        .F_MAX  (F_MAX)
    ) u_model (
        .clk               (clk),
        .rst_n             (rst_n),
        .start_valid       (spad_ia_start_valid),
        .start             (spad_ia_start),
        .gate              (ia_spad_start_ready),
        .stream_start      (ia_flat_start_valid),
        .dense_valid       (model_dense_valid),
        .dense_index       (model_dense_index),
        .row_valid         (model_row_valid),
        .row_feature       (model_row_feature),
        .row_col           (model_row_col),
        .row_mask          (model_row_mask),
        .done              (ia_flat_done_valid),
        .overlap           (),
        .entry_busy        (),
        .entry_elapsed     (),
        .entry_last_feature(),
        .entry_dim         (),
        .latest            (),
        .start_seen        (),
        .settled           (),
        .started           ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign ia_flat_dense_valid = model_dense_valid;
    assign ia_flat_dense_index = model_dense_valid ? model_dense_index : any_dense_index;
    assign ia_flat_row_valid = model_row_valid;
    assign ia_flat_row_feature = model_row_valid ? model_row_feature : any_row_feature;
    assign ia_flat_row_col = model_row_valid ? model_row_col : any_row_col;
    assign ia_flat_row_mask = model_row_valid ? model_row_mask : any_row_mask;
    assign ia_flat_start = any_flat_start;
    assign ia_flat_row_data = any_row_data;
    assign ia_flat_dense_data = any_dense_data;
    assign ia_flat_done = any_done;
    assign ia_spad_rd_valid = 1'b0;
    assign ia_spad_rd_mask = '0;
  end else begin : g_array
    /* verilator lint_off PINCONNECTEMPTY */
    fsh_ia #(
        .ARRAY_N(ARRAY_N),
        .D_MAX  (D_MAX),
        .F_MAX  (F_MAX)
    ) u_ia (
        .clk                 (clk),
        .rst_n               (rst_n),
        .spad_ia_start_valid (spad_ia_start_valid),
        .spad_ia_start       (spad_ia_start),
        .ia_spad_start_ready (ia_spad_start_ready),
        .ia_spad_rd_valid    (ia_spad_rd_valid),
        .ia_spad_rd_slot     (),
        .ia_spad_rd_feature  (),
        .ia_spad_rd_chunk    (),
        .ia_spad_rd_mask     (ia_spad_rd_mask),
        .spad_ia_rd_valid    (spad_ia_rd_valid),
        .spad_ia_rd_data     (spad_ia_rd_data),
        .spad_ia_rd_ue       (spad_ia_rd_ue),
        .ia_spad_release     (),
        .ia_spad_release_slot(),
        .ia_flat_start_valid (ia_flat_start_valid),
        .ia_flat_start       (ia_flat_start),
        .ia_flat_row_valid   (ia_flat_row_valid),
        .ia_flat_row_feature (ia_flat_row_feature),
        .ia_flat_row_col     (ia_flat_row_col),
        .ia_flat_row_mask    (ia_flat_row_mask),
        .ia_flat_row_data    (ia_flat_row_data),
        .ia_flat_dense_valid (ia_flat_dense_valid),
        .ia_flat_dense_index (ia_flat_dense_index),
        .ia_flat_dense_data  (ia_flat_dense_data),
        .ia_flat_done_valid  (ia_flat_done_valid),
        .ia_flat_done        (ia_flat_done)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  fsh_flat #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_flat (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spad_ia_start_valid (spad_ia_start_valid),
      .spad_ia_start       (spad_ia_start),
      .flat_spad_slot_free (flat_spad_slot_free),
      .ia_flat_start_valid (ia_flat_start_valid),
      .ia_flat_start       (ia_flat_start),
      .ia_flat_row_valid   (ia_flat_row_valid),
      .ia_flat_row_feature (ia_flat_row_feature),
      .ia_flat_row_col     (ia_flat_row_col),
      .ia_flat_row_mask    (ia_flat_row_mask),
      .ia_flat_row_data    (ia_flat_row_data),
      .ia_flat_dense_valid (ia_flat_dense_valid),
      .ia_flat_dense_index (ia_flat_dense_index),
      .ia_flat_dense_data  (ia_flat_dense_data),
      .ia_flat_done_valid  (ia_flat_done_valid),
      .ia_flat_done        (ia_flat_done),
      .flat_ow_sample_valid(flat_ow_sample_valid),
      .ow_flat_sample_ready(ow_flat_sample_ready),
      .flat_ow_sample      (flat_ow_sample),
      .ow_flat_rd_valid    (ow_flat_rd_valid),
      .ow_flat_rd_slot     (ow_flat_rd_slot),
      .ow_flat_rd_beat     (ow_flat_rd_beat),
      .flat_ow_rd_valid    (flat_ow_rd_valid),
      .flat_ow_rd_data     (flat_ow_rd_data),
      .ow_flat_free_valid  (ow_flat_free_valid),
      .ow_flat_free_slot   (ow_flat_free_slot)
  );

  // Writer stand-in: takes rows, reads every beat in order, frees after the
  // last response
  logic [SLOTS-1:0] writer_taken_q;
  logic [SLOTS-1:0][BEATS_W-1:0] writer_beats_q;
  logic [SLOTS-1:0][BEATS_W-1:0] writer_asked_q;
  logic [SLOTS-1:0][BEATS_W-1:0] writer_back_q;
  logic [SLOTS-1:0] writer_bf16_q;
  logic writer_read_slot_q;
  logic writer_free_slot_q;
  logic writer_gap_q;
  logic [FLAT_RD_LAT-1:0] writer_resp_slot_q;
  logic take_fire;
  logic [FEAT_CNT_W-1:0] take_features;
  logic [ELEMS_W-1:0] take_elems;
  logic [BEATS_W-1:0] take_beats;
  logic read_slot;

  assign ow_flat_sample_ready = any_take;
  assign take_fire = flat_ow_sample_valid && ow_flat_sample_ready;
  assign take_features = FEAT_CNT_W'(flat_ow_sample.sample.meta.last_feature) + FEAT_CNT_W'(1);
  assign take_elems = PAIRS[take_features] +
      (flat_ow_sample.sample.meta.dense_first ?
       ELEMS_W'(dim_value(
      flat_ow_sample.sample.meta.dim
  )) : '0);
  assign take_beats = flat_ow_sample.sample.meta.out_bf16 ?
      BEATS_W'((take_elems + ELEMS_W'(31)) >> 5) : BEATS_W'((take_elems + ELEMS_W'(15)) >> 4);

  assign read_slot = writer_read_slot_q;
  assign ow_flat_rd_valid = rst_n && any_read && !writer_gap_q && writer_taken_q[read_slot] &&
      writer_asked_q[read_slot] != writer_beats_q[read_slot];
  assign ow_flat_rd_slot = read_slot;
  assign ow_flat_rd_beat = OUT_BEAT_W'(writer_asked_q[read_slot]);
  assign ow_flat_free_valid = rst_n && any_free && writer_taken_q[writer_free_slot_q] &&
      writer_back_q[writer_free_slot_q] == writer_beats_q[writer_free_slot_q];
  assign ow_flat_free_slot = writer_free_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_taken_q <= '0;
      writer_beats_q <= '0;
      writer_asked_q <= '0;
      writer_back_q <= '0;
      writer_bf16_q <= '0;
      writer_read_slot_q <= 1'b0;
      writer_free_slot_q <= 1'b0;
      writer_gap_q <= 1'b0;
      writer_resp_slot_q <= '0;
    end else begin
      writer_gap_q <= ow_flat_rd_valid && writer_bf16_q[read_slot];
      writer_resp_slot_q <= {writer_resp_slot_q[FLAT_RD_LAT-2:0], read_slot};
      if (ow_flat_rd_valid) begin
        writer_asked_q[read_slot] <= writer_asked_q[read_slot] + BEATS_W'(1);
        if (writer_asked_q[read_slot] + BEATS_W'(1) == writer_beats_q[read_slot]) begin
          writer_read_slot_q <= !read_slot;
        end
      end
      if (flat_ow_rd_valid) begin
        writer_back_q[writer_resp_slot_q[FLAT_RD_LAT-1]] <=
            writer_back_q[writer_resp_slot_q[FLAT_RD_LAT-1]] + BEATS_W'(1);
      end
      if (ow_flat_free_valid) begin
        writer_taken_q[writer_free_slot_q] <= 1'b0;
        writer_free_slot_q <= !writer_free_slot_q;
      end
      if (take_fire) begin
        writer_taken_q[flat_ow_sample.slot] <= 1'b1;
        writer_beats_q[flat_ow_sample.slot] <= take_beats;
        writer_asked_q[flat_ow_sample.slot] <= '0;
        writer_back_q[flat_ow_sample.slot]  <= '0;
        writer_bf16_q[flat_ow_sample.slot]  <= flat_ow_sample.sample.meta.out_bf16;
      end
    end
  end

  // Invariants that make the induction close. They tie the buffer, the
  // writer and the checker's records to the schedule of the samples in
  // flight.
  localparam int GROUPS = (F_MAX + ARRAY_N - 1) / ARRAY_N;
  localparam int ENTRIES = fml_entries(ARRAY_N);
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int LAT_W = $clog2(fml_lat_max(ARRAY_N, D_MAX, F_MAX) + 2);
  localparam int POS_W = $clog2(OUT_SLOT_WORDS) + 1;
  localparam int POSITIONS = D_MAX + F_MAX * (F_MAX - 1) / 2;
  localparam int STREAM_AT = IA_START_DELAY + IA_RD_REQ_STAGES + SPAD_RD_LAT +
      IA_RD_CAPTURE_STAGES + IA_COL_READ_OFFSET + IA_FEED_STAGES;
  localparam int ROW_AT = fml_latency_k(ARRAY_N) - FLAT_WR_DELAY;
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FILLING = 2'd1;
  localparam logic [1:0] SLOT_FULL = 2'd2;
  localparam logic [1:0] SLOT_HANDED = 2'd3;

  if (IA_MODEL && D_MAX != DIM_STEP) begin : g_dim_check
    $error("fml_out_top: the strengthening invariants are written for D_MAX = %0d", DIM_STEP);
  end

  `include "fml_ia_time.svh"

  // The write-cycle table is needed with the model only
  localparam int TIME_F = IA_MODEL ? F_MAX : 2;

  typedef logic [TIME_F:0][TIME_F-1:0][TIME_F-1:0][LAT_W-1:0] pair_time_t;
  typedef logic [F_MAX-1:0][F_MAX:0][POS_W-1:0] row_base_t;

  // Write cycle of pair (i, j) of F features, counted from the start
  function automatic pair_time_t pair_time_table();
    pair_time_t values;
    values = '0;
    for (int features = 2; features <= TIME_F; features++) begin
      automatic int groups = (features + ARRAY_N - 1) / ARRAY_N;
      for (int i = 0; i < features; i++) begin
        for (int j = i + 1; j < features; j++) begin
          automatic int tile = j / ARRAY_N - i / ARRAY_N;
          for (int group = 0; group < i / ARRAY_N; group++) tile += groups - group;
          values[features][i][j] =
              LAT_W'((tile + 1) * DIM_STEP + i % ARRAY_N + fml_latency_k(ARRAY_N));
        end
      end
    end
    return values;
  endfunction

  function automatic row_base_t row_base_table();
    row_base_t values;
    for (int i = 0; i < F_MAX; i++) begin
      for (int features = 0; features <= F_MAX; features++) begin
        values[i][features] = POS_W'(fml_row_base(i, features));
      end
    end
    return values;
  endfunction

  localparam pair_time_t PAIR_TIME = pair_time_table();
  localparam row_base_t ROW_BASE = row_base_table();

  if (IA_MODEL) begin : g_lemma
    // Model, shadow and checker state
    logic [ENTRIES-1:0] entry_busy;
    logic [ENTRIES-1:0][LAT_W-1:0] entry_elapsed;
    logic [ENTRIES-1:0][FEAT_W-1:0] entry_last_feature;
    logic [ENTRIES-1:0][DIM_W-1:0] entry_dim;
    logic [ENTRY_W-1:0] latest;
    logic [ENTRY_W-1:0] previous;
    logic start_seen;
    logic settled;
    logic started;
    logic [SLOTS-1:0][1:0] state;
    logic [SLOTS-1:0][FEAT_CNT_W-1:0] features;
    logic [SLOTS-1:0][DIM_W-1:0] dim_index;
    logic [SLOTS-1:0] dense_first;
    logic [SLOTS-1:0] out_bf16;
    logic [SLOTS-1:0][LAT_W-1:0] elapsed;
    logic [SLOTS-1:0][POSITIONS-1:0] written;
    logic [SLOTS-1:0][POS_W-1:0] first_pair;
    logic [SLOTS-1:0][POS_W-1:0] elems;
    logic [SLOTS-1:0][BEATS_W-1:0] beats;
    logic [SLOTS-1:0][BEATS_W-1:0] asked;
    logic [SLOTS-1:0][BEATS_W-1:0] back;
    logic [FLAT_RD_LAT-1:0] read_slots;
    logic start_slot;
    logic row_slot;
    logic handover_slot;
    logic stream_slot;
    logic stream_seen;
    logic older;
    logic newer;

    assign entry_busy = g_model.u_model.entry_busy;
    assign entry_elapsed = g_model.u_model.entry_elapsed;
    assign entry_last_feature = g_model.u_model.entry_last_feature;
    assign entry_dim = g_model.u_model.entry_dim;
    assign latest = g_model.u_model.latest;
    assign previous = latest - ENTRY_W'(1);
    assign start_seen = g_model.u_model.start_seen;
    assign settled = g_model.u_model.settled;
    assign started = g_model.u_model.started;
    assign state = u_flat.u_fml_flat_chk.u_shadow.state_q;
    assign features = u_flat.u_fml_flat_chk.u_shadow.features_q;
    assign dim_index = u_flat.u_fml_flat_chk.u_shadow.dim_index_q;
    assign dense_first = u_flat.u_fml_flat_chk.u_shadow.dense_first_q;
    assign out_bf16 = u_flat.u_fml_flat_chk.u_shadow.out_bf16_q;
    assign elapsed = u_flat.u_fml_flat_chk.u_shadow.elapsed_q;
    assign written = u_flat.u_fml_flat_chk.u_shadow.written_q;
    assign first_pair = u_flat.u_fml_flat_chk.u_shadow.slot_first_pair;
    assign elems = u_flat.u_fml_flat_chk.u_shadow.slot_elems;
    assign beats = u_flat.u_fml_flat_chk.u_shadow.slot_beats;
    assign asked = u_flat.u_fml_flat_chk.u_shadow.beats_asked_q;
    assign back = u_flat.u_fml_flat_chk.u_shadow.beats_back_q;
    assign read_slots = u_flat.u_fml_flat_chk.u_shadow.read_slot_q;
    assign start_slot = u_flat.u_fml_flat_chk.u_shadow.start_slot_q;
    assign row_slot = u_flat.u_fml_flat_chk.u_shadow.row_slot_q;
    assign handover_slot = u_flat.u_fml_flat_chk.u_shadow.handover_slot_q;
    assign stream_slot = u_flat.u_fml_flat_chk.u_shadow.stream_slot_q;
    assign stream_seen = u_flat.u_fml_flat_chk.u_shadow.stream_seen_q;

    // The next start goes to the older slot
    assign older = start_slot;
    assign newer = !start_slot;

    // Samples whose rows are still being written
    logic [1:0] used;
    logic [1:0] filling;
    logic [1:0][ENTRY_W-1:0] sample_entry;

    always_comb begin
      sample_entry[0] = latest;
      sample_entry[1] = previous;
      for (int age = 0; age < 2; age++) begin
        automatic logic [ENTRY_W-1:0] index = sample_entry[age];
        used[age] = start_seen && entry_elapsed[index] != '0;
        filling[age] = used[age] && int'(entry_elapsed[index]) <=
            fml_last_row(entry_last_feature[index], entry_dim[index]) + FLAT_WR_DELAY;
      end
    end

    // Model rows and dense elements of delay cycles ago
    function automatic fml_row_t row_view(int delay);
      fml_row_t view;
      view = '0;
      for (int age = 0; age < 2; age++) begin
        automatic logic [ENTRY_W-1:0] index = sample_entry[age];
        automatic fml_row_t row;
        row = fml_row(
            entry_last_feature[index],
            entry_dim[index],
            int'(entry_elapsed[index]) - delay - ROW_AT - DIM_STEP
        );
        if (used[age] && row.valid) view = row;
      end
      return view;
    endfunction

    typedef struct packed {
      logic       valid;
      logic       slot;
      logic [7:0] index;
    } dense_view_t;

    function automatic dense_view_t dense_view(int delay);
      dense_view_t view;
      view = '0;
      for (int age = 0; age < 2; age++) begin
        automatic logic [ENTRY_W-1:0] index = sample_entry[age];
        automatic int cycle = int'(entry_elapsed[index]) - delay - STREAM_AT;
        if (used[age] && cycle >= 0 && cycle < DIM_STEP) begin
          view.valid = 1'b1;
          view.slot  = index[0];
          view.index = 8'(cycle);
        end
      end
      return view;
    endfunction

    // Positions written by now
    logic [SLOTS-1:0][POSITIONS-1:0] written_expect;

    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        written_expect[slot] = '0;
        for (int index = 0; index < DIM_STEP; index++) begin
          if (dense_first[slot] && STREAM_AT + index + FLAT_WR_DELAY < int'(elapsed[slot])) begin
            written_expect[slot][index] = 1'b1;
          end
        end
        for (int i = 0; i < F_MAX; i++) begin
          for (int j = i + 1; j < F_MAX; j++) begin
            automatic logic [POS_W-1:0] pos;
            pos = first_pair[slot] + ROW_BASE[i][features[slot]] + POS_W'(j);
            if (FEAT_CNT_W'(j) < features[slot] &&
                PAIR_TIME[features[slot]][i][j] < elapsed[slot]) begin
              written_expect[slot][pos] = 1'b1;
            end
          end
        end
      end
    end

    fml_row_t row_then[FLAT_WR_DELAY];
    dense_view_t dense_then[FLAT_WR_DELAY];
    logic [FLAT_WR_DELAY-1:0] done_then;
    logic [SLOTS-1:0][2:0] in_flight;
    logic [1:0] rank_older;
    logic [1:0] rank_newer;
    logic next_read;

    // Rank the slot states from filling to free
    function automatic logic [1:0] rank(logic [1:0] slot_state);
      case (slot_state)
        SLOT_FILLING: return 2'd0;
        SLOT_FULL: return 2'd1;
        SLOT_HANDED: return 2'd2;
        default: return 2'd3;
      endcase
    endfunction

    always_comb begin
      for (int stage = 0; stage < FLAT_WR_DELAY; stage++) begin
        row_then[stage]   = row_view(stage + 1);
        dense_then[stage] = dense_view(stage + 1);
        done_then[stage]  = row_then[stage].valid && row_then[stage].last;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        in_flight[slot] = 3'(u_flat.rd_valid_s1 && read_slots[0] == 1'(slot)) +
            3'(u_flat.rd_valid_s2 && read_slots[1] == 1'(slot)) +
            3'(u_flat.rd_valid_s3 && read_slots[2] == 1'(slot)) +
            3'(u_flat.flat_ow_rd_valid_q && read_slots[3] == 1'(slot));
      end
      rank_older = rank(state[older]);
      rank_newer = rank(state[newer]);
      if (state[older] inside {SLOT_FILLING, SLOT_FULL} ||
          (state[older] == SLOT_HANDED && asked[older] != beats[older])) begin
        next_read = older;
      end else if (state[newer] inside {SLOT_FILLING, SLOT_FULL} ||
                   (state[newer] == SLOT_HANDED && asked[newer] != beats[newer])) begin
        next_read = newer;
      end else begin
        next_read = start_slot;
      end
    end

    always_comb begin
      if (rst_n) begin
        // Model: samples in start order, each started through the open gates
        assert ((start_seen || entry_busy == '0) && (settled || !start_seen));
        assert (started == (start_seen && entry_elapsed[latest] == LAT_W'(1)));
        for (int index = 0; index < ENTRIES; index++) begin
          automatic int busy_end = fml_busy_end(entry_last_feature[index], entry_dim[index]);
          assert (entry_busy[index] == (entry_elapsed[index] != '0 &&
                  int'(entry_elapsed[index]) <= busy_end));
          if (entry_elapsed[index] != '0) begin
            assert (entry_last_feature[index] != '0 && int'(entry_last_feature[index]) < F_MAX &&
                    entry_dim[index] == '0);
          end
          if (index != int'(latest) && index != int'(previous)) begin
            assert (!entry_busy[index]);
          end
        end
        assert (start_seen || entry_elapsed == '0);
        for (int index = 0; index < ENTRIES; index++) begin
          if (start_seen && index <= int'(latest)) begin
            assert (entry_elapsed[index] != '0);
          end
        end
        if (used[1]) begin
          assert (used[0] && (entry_elapsed[previous] == '1 ||
                  int'(entry_elapsed[previous]) >= int'(entry_elapsed[latest]) +
                  fml_tiles(entry_last_feature[previous]) * DIM_STEP));
        end

        // Shadow slots against the samples in flight
        for (int slot = 0; slot < SLOTS; slot++) begin
          assert ((state[slot] == SLOT_FILLING) ==
                  ((filling[0] && latest[0] == 1'(slot)) || (filling[1] && previous[0] == 1'(slot))));
        end
        for (int age = 0; age < 2; age++) begin
          if (filling[age]) begin
            assert (elapsed[sample_entry[age][0]] == entry_elapsed[sample_entry[age]] &&
                    features[sample_entry[age][0]] ==
                    FEAT_CNT_W'(entry_last_feature[sample_entry[age]]) + FEAT_CNT_W'(1) &&
                    dim_index[sample_entry[age][0]] == entry_dim[sample_entry[age]]);
          end
        end
        assert (start_slot == (start_seen ? !latest[0] : 1'b0));
        assert (stream_seen == (used[0] && int'(entry_elapsed[latest]) > STREAM_AT || used[1]));
        if (stream_seen) begin
          assert (stream_slot == (int'(entry_elapsed[latest]) > STREAM_AT ? latest[0] : previous[0]));
        end
        assert (rank_older >= rank_newer);
        assert (row_slot == (state[older] == SLOT_FILLING ? older :
                             state[newer] == SLOT_FILLING ? newer : start_slot));
        assert (handover_slot == (state[older] inside {SLOT_FILLING, SLOT_FULL} ? older :
                                  state[newer] inside {SLOT_FILLING, SLOT_FULL} ? newer : start_slot));
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (state[slot] == SLOT_FILLING) begin
            assert (written[slot] == written_expect[slot]);
          end
          if (state[slot] != SLOT_FREE) begin
            assert (features[slot] >= FEAT_CNT_W'(2) && int'(features[slot]) <= F_MAX &&
                    dim_index[slot] == '0 &&
                    int'(u_flat.u_fml_flat_chk.u_shadow.dim_q[slot]) == DIM_STEP);
          end
        end

        // Checker delay stages against the model
        for (int stage = 0; stage < FLAT_WR_DELAY; stage++) begin
          assert (u_flat.u_fml_flat_chk.row_valid_q[stage] == row_then[stage].valid &&
                  u_flat.u_fml_flat_chk.done_q[stage] == done_then[stage] &&
                  u_flat.u_fml_flat_chk.dense_valid_q[stage] == dense_then[stage].valid);
          if (row_then[stage].valid) begin
            assert (u_flat.u_fml_flat_chk.row_feature_q[stage] == row_then[stage].feature &&
                    u_flat.u_fml_flat_chk.row_col_q[stage] == row_then[stage].col &&
                    u_flat.u_fml_flat_chk.row_mask_q[stage] == ARRAY_N'(row_then[stage].mask));
          end
          if (dense_then[stage].valid) begin
            assert (u_flat.u_fml_flat_chk.dense_slot_q[stage] == dense_then[stage].slot &&
                    u_flat.u_fml_flat_chk.dense_index_q[stage] == dense_then[stage].index);
          end
        end
        assert (u_flat.u_fml_flat_chk.settled_q == settled);

        // Slot reservation and sample description in the buffer
        assert (u_flat.res_slot_q == start_slot && u_flat.setup_valid_q == started);
        if (started) begin
          assert (u_flat.setup_slot_q == !start_slot);
        end
        for (int slot = 0; slot < SLOTS; slot++) begin
          assert (u_flat.slot_busy_q[slot] == (state[slot] != SLOT_FREE));
          if (state[slot] != SLOT_FREE) begin
            assert (FEAT_CNT_W'(u_flat.slot_meta_q[slot].last_feature) + FEAT_CNT_W'(1) ==
                    features[slot] && u_flat.slot_meta_q[slot].dim == dim_index[slot] &&
                    u_flat.slot_meta_q[slot].dense_first == dense_first[slot] &&
                    u_flat.slot_meta_q[slot].out_bf16 == out_bf16[slot]);
            if (!(started && u_flat.setup_slot_q == 1'(slot))) begin
              assert (u_flat.slot_features_q[slot] == features[slot] &&
                      u_flat.slot_first_pair_q[slot] == first_pair[slot][POS_W-2:0] &&
                      u_flat.slot_elems_q[slot] == elems[slot][POS_W-2:0]);
            end
          end
        end

        // Stream order in the buffer
        assert (u_flat.stream_cur_q == stream_slot &&
                u_flat.stream_next_q == (stream_seen ? !stream_slot : 1'b0) &&
                u_flat.row_slot_q == (row_slot ^ u_flat.u_fml_flat_chk.done_q[0] ^
                                      u_flat.u_fml_flat_chk.done_q[1]));

        // Write stage 1
        assert (u_flat.row_valid_s1 == row_then[0].valid &&
                u_flat.done_valid_s1 == done_then[0] && u_flat.done_valid_s2 == done_then[1]);
        if (row_then[0].valid) begin
          automatic logic owner = row_slot ^ u_flat.u_fml_flat_chk.done_q[1];
          automatic logic [POS_W-1:0] base;
          base = first_pair[owner] +
              ROW_BASE[row_then[0].feature][features[owner]] + POS_W'(row_then[0].col);
          assert (u_flat.row_slot_s1 == owner &&
                  u_flat.row_mask_s1 == OUT_LANES'(ARRAY_N'(row_then[0].mask)) &&
                  u_flat.row_base_s1 == base[POS_W-2:0] &&
                  u_flat.row_data_s1 == AXI_DATA_W'(u_flat.u_fml_flat_chk.row_data_q[0]));
        end
        if (done_then[0]) begin
          assert (u_flat.done_slot_s1 == (row_slot ^ u_flat.u_fml_flat_chk.done_q[1]));
        end
        if (done_then[1]) begin
          assert (u_flat.done_slot_s2 == row_slot);
        end
        assert (u_flat.dense_valid_s1 == (dense_then[0].valid && dense_first[dense_then[0].slot]));
        if (dense_then[0].valid) begin
          assert (u_flat.dense_slot_s1 == dense_then[0].slot &&
                  u_flat.dense_index_s1 == dense_then[0].index &&
                  u_flat.dense_data_s1 == u_flat.u_fml_flat_chk.widen(
              u_flat.u_fml_flat_chk.dense_data_q[0]));
        end

        // Hand-over queue holds the full slots, oldest first
        begin
          automatic int   full = int'(state[0] == SLOT_FULL) + int'(state[1] == SLOT_FULL);
          automatic logic head = u_flat.u_handoff_fifo.fifo_rd_ptr_q;
          assert (int'(u_flat.u_handoff_fifo.fifo_level_q) == full &&
                  u_flat.u_handoff_fifo.fifo_push_ready_q == (full != SLOTS && settled) &&
                  u_flat.u_handoff_fifo.fifo_pop_valid_q == (full != 0) &&
                  u_flat.u_handoff_fifo.fifo_wr_ptr_q == head + 1'(full));
          for (int entry = 0; entry < SLOTS; entry++) begin
            if (entry < full) begin
              automatic logic slot = handover_slot ^ 1'(entry);
              automatic osample_t queued = u_flat.u_handoff_fifo.fifo_mem_q[head^1'(entry)];
              assert (queued.slot == slot && queued.sample.meta == u_flat.slot_meta_q[slot]);
            end
          end
        end

        // Writer against the handed-over slots
        assert (writer_free_slot_q == (state[older] != SLOT_FREE ? older :
                                       state[newer] != SLOT_FREE ? newer : start_slot) &&
                writer_read_slot_q == next_read &&
                writer_resp_slot_q == read_slots);
        for (int slot = 0; slot < SLOTS; slot++) begin
          assert (writer_taken_q[slot] == (state[slot] == SLOT_HANDED) &&
                  back[slot] <= asked[slot] &&
                  BEATS_W'(in_flight[slot]) == asked[slot] - back[slot]);
          if (state[slot] == SLOT_HANDED) begin
            assert (writer_beats_q[slot] == beats[slot] && writer_asked_q[slot] == asked[slot] &&
                    writer_back_q[slot] == back[slot] && writer_bf16_q[slot] == out_bf16[slot] &&
                    asked[slot] <= beats[slot] && beats[slot] != '0);
          end else begin
            assert (in_flight[slot] == '0 &&
                    (state[slot] == SLOT_FREE || (asked[slot] == '0 && back[slot] == '0)));
          end
        end
        if (state[older] == SLOT_HANDED && asked[older] != beats[older]) begin
          assert (state[newer] != SLOT_HANDED || asked[newer] == '0);
        end
        assert (writer_gap_q == (u_flat.rd_valid_s1 && out_bf16[read_slots[0]]));
        if (u_flat.rd_valid_s1) begin
          assert (u_flat.rd_slot_s1 == read_slots[0] && u_flat.rd_bf16_s1 == out_bf16[read_slots[0]]);
        end
      end
    end
  end

  fml_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
