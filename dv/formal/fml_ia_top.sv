// Interaction array proof harness

module fml_ia_top
  import fsh_pkg::*;
  import fml_pkg::*;
#(
    parameter int ARRAY_N = 2,
    parameter int D_MAX = 16,
    parameter int F_MAX = 6,
    localparam int CHUNK_BITS = 64 * 16,
    localparam int CHUNK_IDX_W = ((D_MAX * ARRAY_N + 63) / 64 > 1) ? $clog2(
        (D_MAX * ARRAY_N + 63) / 64
    ) : 1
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
    input logic   [   ARRAY_N-1:0] any_rd_ue
);

  logic spad_ia_start_valid;
  sample_t spad_ia_start;
  logic ia_spad_start_ready;
  logic ia_spad_rd_valid;
  logic ia_spad_rd_slot;
  logic [FEAT_W-1:0] ia_spad_rd_feature;
  logic [CHUNK_IDX_W-1:0] ia_spad_rd_chunk;
  logic [ARRAY_N-1:0] ia_spad_rd_mask;
  logic spad_ia_rd_valid;
  logic [CHUNK_BITS-1:0] spad_ia_rd_data;
  logic [ARRAY_N-1:0] spad_ia_rd_ue;

  /* verilator lint_off PINCONNECTEMPTY */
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
      .start_gate         (ia_spad_start_ready),
      .spad_ia_start_valid(spad_ia_start_valid),
      .spad_ia_start      (spad_ia_start),
      .ia_spad_rd_valid   (ia_spad_rd_valid),
      .ia_spad_rd_mask    (ia_spad_rd_mask),
      .spad_ia_rd_valid   (spad_ia_rd_valid),
      .spad_ia_rd_data    (spad_ia_rd_data),
      .spad_ia_rd_ue      (spad_ia_rd_ue)
  );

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
      .ia_spad_rd_slot     (ia_spad_rd_slot),
      .ia_spad_rd_feature  (ia_spad_rd_feature),
      .ia_spad_rd_chunk    (ia_spad_rd_chunk),
      .ia_spad_rd_mask     (ia_spad_rd_mask),
      .spad_ia_rd_valid    (spad_ia_rd_valid),
      .spad_ia_rd_data     (spad_ia_rd_data),
      .spad_ia_rd_ue       (spad_ia_rd_ue),
      .ia_spad_release     (),
      .ia_spad_release_slot(),
      .ia_flat_start_valid (),
      .ia_flat_start       (),
      .ia_flat_row_valid   (),
      .ia_flat_row_feature (),
      .ia_flat_row_col     (),
      .ia_flat_row_mask    (),
      .ia_flat_row_data    (),
      .ia_flat_dense_valid (),
      .ia_flat_dense_index (),
      .ia_flat_dense_data  (),
      .ia_flat_done_valid  (),
      .ia_flat_done        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Invariants that make the induction close. Each register of the array's
  // control path is tied to the schedule of the sample that owns it.
  localparam int GROUPS = (F_MAX + ARRAY_N - 1) / ARRAY_N;
  localparam int ENTRIES = fml_entries(ARRAY_N);
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int LAT_W = $clog2(fml_lat_max(ARRAY_N, D_MAX, F_MAX) + 2);
  localparam int STAGE_FEED = IA_RD_REQ_STAGES + SPAD_RD_LAT + IA_RD_CAPTURE_STAGES +
      IA_COL_READ_OFFSET + IA_FEED_STAGES;
  localparam int DRAIN_DELAY = IA_PE_INPUT_STAGES - 1 + BF16_MUL_STAGES + FP_ADD_STAGES;
  localparam int COMB_DEPTH = IA_BUS_STAGES + FP_ADD_STAGES - 1 + IA_COMBINE_STAGES;
  localparam int DRAIN_AT = STAGE_FEED + DRAIN_DELAY;
  localparam int POP_AT = DRAIN_AT + ARRAY_N + COMB_DEPTH - 1;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int LOAD_STEPS = FP_ADD_STAGES;
  localparam logic [FEAT_W-1:0] GROUP_MASK = ~(FEAT_W'(ARRAY_N) - FEAT_W'(1));

  `include "fml_ia_time.svh"

  typedef struct packed {
    logic              valid;
    logic [31:0]       step;
    logic [FEAT_W-1:0] row;
    logic [FEAT_W-1:0] col;
    logic              first;
    logic              last;
    logic [FEAT_W-1:0] last_feature;
  } view_t;

  typedef struct packed {
    logic [FEAT_W-1:0] row;
    logic [FEAT_W-1:0] col;
    logic              diag;
    logic [FEAT_W-1:0] last_feature;
    logic              last;
  } tile_t;

  logic [ENTRIES-1:0] entry_busy;
  logic [ENTRIES-1:0][LAT_W-1:0] entry_elapsed;
  logic [ENTRIES-1:0][FEAT_W-1:0] entry_last_feature;
  logic [ENTRIES-1:0][DIM_W-1:0] entry_dim;
  logic [ENTRY_W-1:0] latest;
  logic start_seen;
  logic settled;
  logic started;

  assign entry_busy = u_ia.u_fml_ia_chk.u_model.entry_busy;
  assign entry_elapsed = u_ia.u_fml_ia_chk.u_model.entry_elapsed;
  assign entry_last_feature = u_ia.u_fml_ia_chk.u_model.entry_last_feature;
  assign entry_dim = u_ia.u_fml_ia_chk.u_model.entry_dim;
  assign latest = u_ia.u_fml_ia_chk.u_model.latest;
  assign start_seen = u_ia.u_fml_ia_chk.u_model.start_seen;
  assign settled = u_ia.u_fml_ia_chk.u_model.settled;
  assign started = u_ia.u_fml_ia_chk.u_model.started;

  // Sequencer state of delay cycles ago
  function automatic view_t seq_view(int delay);
    view_t view;
    view = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      automatic fml_tile_t tile;
      tile = fml_seq(entry_last_feature[index], entry_dim[index],
                     int'(entry_elapsed[index]) - 1 - delay);
      if (entry_busy[index] && tile.valid) begin
        view.valid = 1'b1;
        view.step = tile.step;
        view.row = tile.row;
        view.col = tile.col;
        view.first = tile.first;
        view.last = tile.last;
        view.last_feature = entry_last_feature[index];
      end
    end
    return view;
  endfunction

  function automatic logic drain_at(int delay);
    view_t view;
    view = seq_view(delay);
    return view.valid && view.step == DIM_STEP - LOAD_STEPS;
  endfunction

  function automatic tile_t tile_of(view_t view);
    tile_t tile;
    tile.row = view.row;
    tile.col = view.col;
    tile.diag = view.row == view.col;
    tile.last_feature = view.last_feature;
    tile.last = view.last;
    return tile;
  endfunction

  // Tiles between their push and their pop, oldest first
  logic [31:0] queue_count;
  tile_t queue_expect[QUEUE_DEPTH];

  always_comb begin
    queue_count = '0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) queue_expect[slot] = '0;
    for (int age = ENTRIES - 1; age >= 0; age--) begin
      automatic logic [ENTRY_W-1:0] index = latest - ENTRY_W'(age);
      for (int tile = 0; tile < GROUPS * (GROUPS + 1) / 2; tile++) begin
        automatic int pushed = tile * DIM_STEP + 3;
        automatic int popped = tile * DIM_STEP + DIM_STEP - 3 + POP_AT;
        automatic fml_tile_t info = fml_tile(entry_last_feature[index], tile);
        if (entry_busy[index] && tile < fml_tiles(
                entry_last_feature[index]
            ) && int'(entry_elapsed[index]) >= pushed && int'(entry_elapsed[index]) <= popped) begin
          for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
            if (queue_count == slot) begin
              queue_expect[slot].row = info.row;
              queue_expect[slot].col = info.col;
              queue_expect[slot].diag = info.row == info.col;
              queue_expect[slot].last_feature = entry_last_feature[index];
              queue_expect[slot].last = info.last;
            end
          end
          queue_count = queue_count + 1;
        end
      end
    end
  end

  view_t view_now;
  view_t view_feed[STAGE_FEED+1];
  view_t view_out[ARRAY_N];
  logic [ARRAY_N-1:0] out_hit;

  always_comb begin
    view_now = seq_view(0);
    for (int stage = 0; stage <= STAGE_FEED; stage++) view_feed[stage] = seq_view(stage);
    for (int row = 0; row < ARRAY_N; row++) begin
      view_out[row] = seq_view(POP_AT + 1 + row);
      out_hit[row]  = view_out[row].valid && view_out[row].step == DIM_STEP - LOAD_STEPS;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Timing model: samples in start order, each started through the open gate
      for (int age = 0; age < ENTRIES - 1; age++) begin
        automatic logic [ENTRY_W-1:0] newer = latest - ENTRY_W'(age);
        automatic logic [ENTRY_W-1:0] older = latest - ENTRY_W'(age + 1);
        if (entry_busy[older]) begin
          assert (entry_busy[newer] && int'(entry_elapsed[older]) >= int'(entry_elapsed[newer]) +
                  fml_tiles(entry_last_feature[older]) * DIM_STEP);
        end
      end
      for (int index = 0; index < ENTRIES; index++) begin
        if (entry_busy[index]) begin
          assert (entry_elapsed[index] != '0 && int'(entry_elapsed[index]) <= fml_busy_end(
                  entry_last_feature[index], entry_dim[index]) && entry_last_feature[index] != '0 &&
                  int'(entry_last_feature[index]) < F_MAX && entry_dim[index] == '0);
        end
      end
      if (start_seen && !entry_busy[latest]) begin
        l_model_latest :
        assert (int'(entry_elapsed[latest]) >= fml_tiles(entry_last_feature[latest]) * DIM_STEP);
      end
      l_model_first : assert ((start_seen || entry_busy == '0) && (settled || !start_seen));
      l_model_started :
      assert (started == (start_seen && entry_busy[latest] && entry_elapsed[latest] == LAT_W'(1)));

      // Sequencer
      l_seq_active : assert (u_ia.u_seq.seq_active_q == view_now.valid);
      if (view_now.valid) begin
        l_seq_walk :
        assert (int'(u_ia.u_seq.seq_step_q) == int'(view_now.step) &&
                u_ia.u_seq.seq_row_q == view_now.row && u_ia.u_seq.seq_col_q == view_now.col &&
                u_ia.u_seq.seq_first_tile_q == view_now.first &&
                u_ia.u_seq.seq_last_tile_q == view_now.last);
        l_seq_config :
        assert (u_ia.u_seq.seq_last_feature_q == view_now.last_feature &&
                u_ia.u_seq.seq_last_col_q == (view_now.last_feature & GROUP_MASK) &&
                u_ia.u_seq.seq_last_row_q == (((view_now.last_feature & ~GROUP_MASK) == '0) ?
                    (view_now.last_feature & GROUP_MASK) - FEAT_W'(ARRAY_N) :
                    (view_now.last_feature & GROUP_MASK)) &&
                int'(u_ia.u_seq.seq_step_last_q) == DIM_STEP - 1 &&
                int'(u_ia.u_seq.seq_step_drain_q) == DIM_STEP - LOAD_STEPS);
      end

      // Stream control and tile descriptors
      l_seq_feed :
      assert (u_ia.u_seq.seq_feed_valid == view_feed[1].valid &&
              u_ia.u_seq.seq_out_tile_valid == (view_feed[1].valid && view_feed[1].step == 0));
      if (view_feed[1].valid) begin
        l_seq_feed_ctl :
        assert (int'(u_ia.u_seq.seq_feed_step) == int'(view_feed[1].step) &&
                u_ia.u_seq.seq_feed_first_tile == view_feed[1].first &&
                u_ia.u_seq.seq_feed_sample_first == (view_feed[1].first && view_feed[1].step == 0) &&
                u_ia.u_seq.seq_feed_drain == (view_feed[1].step == DIM_STEP - LOAD_STEPS));
      end
      if (view_feed[1].valid && view_feed[1].step == 0) begin
        l_seq_tile :
        assert (u_ia.u_seq.seq_out_tile_row == view_feed[1].row &&
                u_ia.u_seq.seq_out_tile_col == view_feed[1].col &&
                u_ia.u_seq.seq_out_tile_diag == (view_feed[1].row == view_feed[1].col) &&
                u_ia.u_seq.seq_out_tile_last_feature == view_feed[1].last_feature &&
                u_ia.u_seq.seq_out_tile_last == view_feed[1].last);
      end

      // Feed control pipeline
      for (int stage = 2; stage <= STAGE_FEED; stage++) begin
        assert (u_ia.u_feed.feed_ctl_valid_q[stage] == view_feed[stage].valid);
        if (view_feed[stage].valid) begin
          assert (int'(u_ia.u_feed.feed_ctl_q[stage].step) == int'(view_feed[stage].step) &&
                  u_ia.u_feed.feed_ctl_q[stage].first_tile == view_feed[stage].first &&
                  u_ia.u_feed.feed_ctl_q[stage].sample_first ==
                  (view_feed[stage].first && view_feed[stage].step == 0) &&
                  u_ia.u_feed.feed_ctl_q[stage].drain ==
                  (view_feed[stage].step == DIM_STEP - LOAD_STEPS));
        end
      end

      // Drain tokens
      for (int stage = 0; stage < DRAIN_DELAY; stage++) begin
        assert (u_ia.u_feed.feed_drain_q[stage] == drain_at(STAGE_FEED + 1 + stage));
      end
      for (int col = 1; col < ARRAY_N; col++) begin
        assert (u_ia.array_comb_drain[col] == drain_at(DRAIN_AT + col));
      end
      for (int stage = 0; stage < COMB_DEPTH; stage++) begin
        assert (u_ia.comb_out_start_q[stage] == drain_at(DRAIN_AT + ARRAY_N + stage));
      end

      // Tile queue
      l_queue_level :
      assert (int'(u_ia.u_out.u_tile_fifo.fifo_level_q) == int'(queue_count) &&
              u_ia.u_out.u_tile_fifo.fifo_push_ready_q == (queue_count != QUEUE_DEPTH && settled) &&
              u_ia.u_out.u_tile_fifo.fifo_pop_valid_q == (queue_count != 0) &&
              u_ia.u_out.u_tile_fifo.fifo_wr_ptr_q ==
              u_ia.u_out.u_tile_fifo.fifo_rd_ptr_q + QUEUE_PTR_W'(queue_count));
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (slot < int'(queue_count)) begin
          assert (u_ia.u_out.u_tile_fifo.fifo_mem_q[u_ia.u_out.u_tile_fifo.fifo_rd_ptr_q +
                  QUEUE_PTR_W'(slot)] == queue_expect[slot]);
        end
      end

      // Output rows
      l_out_active : assert (u_ia.u_out.out_active_q == (out_hit != '0));
      for (int row = 0; row < ARRAY_N; row++) begin
        if (out_hit[row]) begin
          assert (int'(u_ia.u_out.out_row_q) == row &&
                  u_ia.u_out.out_tile_row_q == view_out[row].row &&
                  u_ia.u_out.out_tile_col_q == view_out[row].col &&
                  u_ia.u_out.out_tile_diag_q == (view_out[row].row == view_out[row].col) &&
                  u_ia.u_out.out_tile_last_q == view_out[row].last &&
                  int'(u_ia.u_out.out_last_row_q) ==
                  ((int'(view_out[row].last_feature) - 1) & (ARRAY_N - 1)));
          for (int col = 0; col < ARRAY_N; col++) begin
            assert (u_ia.u_out.out_col_ok_q[col] ==
                    (int'(view_out[row].col) + col <= int'(view_out[row].last_feature)));
          end
        end
      end
    end
  end

  fml_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
