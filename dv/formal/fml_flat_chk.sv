// Output buffer checks

module fml_flat_chk
  import fsh_pkg::*;
  import fml_pkg::*;
#(
    parameter  int ARRAY_N = DEFAULT_ARRAY_N,
    parameter  int D_MAX   = DEFAULT_D_MAX,
    parameter  int F_MAX   = DEFAULT_F_MAX,
    localparam int SLOTS   = 2,
    localparam int LINE_W  = $clog2(OUT_SLOT_WORDS / OUT_LANES),
    localparam int POS_W   = $clog2(OUT_SLOT_WORDS) + 1,
    localparam int LAT_W   = $clog2(fml_lat_max(ARRAY_N, D_MAX, F_MAX) + 2),
    localparam int BEATS_W = OUT_BEAT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Sample start and slot gate
    input logic    spad_ia_start_valid,
    input sample_t spad_ia_start,
    input logic    flat_spad_slot_free,

    // Interaction array streams
    input logic                  ia_flat_start_valid,
    input logic                  ia_flat_row_valid,
    input logic [    FEAT_W-1:0] ia_flat_row_feature,
    input logic [    FEAT_W-1:0] ia_flat_row_col,
    input logic [   ARRAY_N-1:0] ia_flat_row_mask,
    input logic [ARRAY_N*32-1:0] ia_flat_row_data,
    input logic                  ia_flat_dense_valid,
    input logic [           7:0] ia_flat_dense_index,
    input logic [          15:0] ia_flat_dense_data,
    input logic                  ia_flat_done_valid,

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

    // Buffer RAM inputs
    input logic [ SLOTS-1:0][OUT_LANES-1:0] ram_en_q,
    input logic [ SLOTS-1:0][OUT_LANES-1:0] ram_we_q,
    input logic [ SLOTS-1:0][OUT_LANES-1:0] ram_dense_q,
    input logic [LINE_W-1:0]                ram_addr_q       [    SLOTS][OUT_LANES],
    input logic [      31:0]                ram_row_wdata_q  [OUT_LANES],
    input logic [      31:0]                ram_dense_wdata_q
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FILLING = 2'd1;
  localparam logic [1:0] SLOT_FULL = 2'd2;
  localparam logic [1:0] SLOT_HANDED = 2'd3;
  localparam int LANE_W = $clog2(OUT_LANES);

  typedef logic [F_MAX-1:0][F_MAX:0][POS_W-1:0] row_base_t;

  // Pair (i, j) is at P0 + i F - i (i + 1) / 2 + (j - i - 1), so row i starts
  // at P0 plus this table entry plus j
  function automatic row_base_t row_base_table();
    row_base_t values;
    for (int i = 0; i < F_MAX; i++) begin
      for (int features = 0; features <= F_MAX; features++) begin
        values[i][features] = POS_W'(fml_row_base(i, features));
      end
    end
    return values;
  endfunction

  localparam row_base_t ROW_BASE = row_base_table();

  // BF16 widened to FP32 with the canonical NaN
  function automatic logic [31:0] widen(logic [15:0] bf16);
    if (bf16[14:7] == 8'hff && bf16[6:0] != '0) return FP32_QNAN;
    return {bf16, 16'h0000};
  endfunction

  // Shadow of the output slots
  logic [SLOTS-1:0][OUT_LANES-1:0] buffer_write;
  logic [SLOTS-1:0][OUT_LANES-1:0][LINE_W-1:0] buffer_line;
  logic [SLOTS-1:0][1:0] slot_state;
  logic [SLOTS-1:0][FEAT_CNT_W-1:0] slot_features;
  logic [SLOTS-1:0][POS_W-1:0] slot_dim;
  logic [SLOTS-1:0] slot_dense_first;
  logic [SLOTS-1:0] slot_out_bf16;
  logic [SLOTS-1:0][POS_W-1:0] slot_first_pair;
  logic [SLOTS-1:0][POS_W-1:0] slot_elems;
  logic [SLOTS-1:0][LAT_W-1:0] slot_elapsed;
  logic [SLOTS-1:0][LAT_W-1:0] slot_latency;
  logic [SLOTS-1:0][BEATS_W-1:0] slot_beats;
  logic [SLOTS-1:0][BEATS_W-1:0] slot_beats_asked;
  logic [SLOTS-1:0][BEATS_W-1:0] slot_beats_back;
  logic start_slot;
  logic row_slot;
  logic dense_slot;
  logic handover_slot;
  logic [SLOTS-1:0] write_twice;
  logic [SLOTS-1:0] write_outside;
  logic [SLOTS-1:0] write_idle;
  logic [SLOTS-1:0] pairs_done;
  logic [SLOTS-1:0] row_done;
  logic read_slot;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < OUT_LANES; lane++) begin
        buffer_write[slot][lane] = ram_en_q[slot][lane] && ram_we_q[slot][lane];
        buffer_line[slot][lane]  = ram_addr_q[slot][lane];
      end
    end
  end

  fml_flat_shadow #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_shadow (
      .clk                 (clk),
      .rst_n               (rst_n),
      .spad_ia_start_valid (spad_ia_start_valid),
      .spad_ia_start       (spad_ia_start),
      .ia_flat_start_valid (ia_flat_start_valid),
      .buffer_write        (buffer_write),
      .buffer_line         (buffer_line),
      .flat_ow_sample_valid(flat_ow_sample_valid),
      .ow_flat_sample_ready(ow_flat_sample_ready),
      .flat_ow_sample      (flat_ow_sample),
      .ow_flat_rd_valid    (ow_flat_rd_valid),
      .ow_flat_rd_slot     (ow_flat_rd_slot),
      .ow_flat_rd_beat     (ow_flat_rd_beat),
      .flat_ow_rd_valid    (flat_ow_rd_valid),
      .ow_flat_free_valid  (ow_flat_free_valid),
      .ow_flat_free_slot   (ow_flat_free_slot),
      .slot_state          (slot_state),
      .slot_features       (slot_features),
      .slot_dim            (slot_dim),
      .slot_dense_first    (slot_dense_first),
      .slot_out_bf16       (slot_out_bf16),
      .slot_first_pair     (slot_first_pair),
      .slot_elems          (slot_elems),
      .slot_elapsed        (slot_elapsed),
      .slot_latency        (slot_latency),
      .slot_beats          (slot_beats),
      .slot_beats_asked    (slot_beats_asked),
      .slot_beats_back     (slot_beats_back),
      .start_slot          (start_slot),
      .row_slot            (row_slot),
      .dense_slot          (dense_slot),
      .handover_slot       (handover_slot),
      .write_twice         (write_twice),
      .write_outside       (write_outside),
      .write_idle          (write_idle),
      .pairs_done          (pairs_done),
      .row_done            (row_done),
      .read_slot           (read_slot)
  );

  // Delay the streams to the write cycle
  logic [FLAT_WR_DELAY-1:0] row_valid_q;
  logic [FEAT_W-1:0] row_feature_q[FLAT_WR_DELAY];
  logic [FEAT_W-1:0] row_col_q[FLAT_WR_DELAY];
  logic [ARRAY_N-1:0] row_mask_q[FLAT_WR_DELAY];
  logic [ARRAY_N*32-1:0] row_data_q[FLAT_WR_DELAY];
  logic [FLAT_WR_DELAY-1:0] done_q;
  logic [FLAT_WR_DELAY-1:0] dense_valid_q;
  logic [FLAT_WR_DELAY-1:0] dense_slot_q;
  logic [7:0] dense_index_q[FLAT_WR_DELAY];
  logic [15:0] dense_data_q[FLAT_WR_DELAY];
  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= '0;
      done_q <= '0;
      dense_valid_q <= '0;
      settled_q <= 1'b0;
    end else begin
      row_valid_q <= {row_valid_q[FLAT_WR_DELAY-2:0], ia_flat_row_valid};
      done_q <= {done_q[FLAT_WR_DELAY-2:0], ia_flat_done_valid};
      dense_valid_q <= {dense_valid_q[FLAT_WR_DELAY-2:0], ia_flat_dense_valid};
      settled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    row_feature_q[0] <= ia_flat_row_feature;
    row_col_q[0] <= ia_flat_row_col;
    row_mask_q[0] <= ia_flat_row_mask;
    row_data_q[0] <= ia_flat_row_data;
    dense_slot_q <= {dense_slot_q[FLAT_WR_DELAY-2:0], dense_slot};
    dense_index_q[0] <= ia_flat_dense_index;
    dense_data_q[0] <= ia_flat_dense_data;
    for (int stage = 1; stage < FLAT_WR_DELAY; stage++) begin
      row_feature_q[stage] <= row_feature_q[stage-1];
      row_col_q[stage] <= row_col_q[stage-1];
      row_mask_q[stage] <= row_mask_q[stage-1];
      row_data_q[stage] <= row_data_q[stage-1];
      dense_index_q[stage] <= dense_index_q[stage-1];
      dense_data_q[stage] <= dense_data_q[stage-1];
    end
  end

  // Expected writes of this cycle
  logic row_valid;
  logic [FEAT_W-1:0] row_i;
  logic [FEAT_W-1:0] row_col;
  logic [ARRAY_N-1:0] row_mask;
  logic [ARRAY_N-1:0] lane_pair_ok;
  logic dense_valid;
  logic dense_owner;
  logic [7:0] dense_index;
  logic [SLOTS-1:0][OUT_LANES-1:0] expect_row;
  logic [SLOTS-1:0][OUT_LANES-1:0] expect_dense;
  logic [SLOTS-1:0][OUT_LANES-1:0][LINE_W-1:0] expect_line;
  logic [OUT_LANES-1:0][31:0] expect_row_data;
  logic [SLOTS-1:0][OUT_LANES-1:0] line_ok;
  logic [SLOTS-1:0][OUT_LANES-1:0] data_ok;

  assign row_valid = row_valid_q[FLAT_WR_DELAY-1];
  assign row_i = row_feature_q[FLAT_WR_DELAY-1];
  assign row_col = row_col_q[FLAT_WR_DELAY-1];
  assign row_mask = row_mask_q[FLAT_WR_DELAY-1];
  assign dense_valid = dense_valid_q[FLAT_WR_DELAY-1];
  assign dense_owner = dense_slot_q[FLAT_WR_DELAY-1];
  assign dense_index = dense_index_q[FLAT_WR_DELAY-1];

  always_comb begin
    expect_row = '0;
    expect_dense = '0;
    expect_line = '0;
    expect_row_data = '0;
    lane_pair_ok = '1;
    for (int lane = 0; lane < ARRAY_N; lane++) begin
      automatic logic [ FEAT_W:0] j = (FEAT_W + 1)'(row_col) + (FEAT_W + 1)'(lane);
      automatic logic [POS_W-1:0] pos;
      pos = slot_first_pair[row_slot] + ROW_BASE[row_i][slot_features[row_slot]] + POS_W'(j);
      if (row_valid && row_mask[lane]) begin
        lane_pair_ok[lane] = (FEAT_W + 1)'(row_i) < j && FEAT_CNT_W'(j) < slot_features[row_slot];
        expect_row[row_slot][pos[LANE_W-1:0]] = 1'b1;
        expect_line[row_slot][pos[LANE_W-1:0]] = LINE_W'(pos >> LANE_W);
        expect_row_data[pos[LANE_W-1:0]] = row_data_q[FLAT_WR_DELAY-1][32*lane+:32];
      end
    end
    if (dense_valid && slot_dense_first[dense_owner]) begin
      expect_dense[dense_owner][dense_index[LANE_W-1:0]] = 1'b1;
      expect_line[dense_owner][dense_index[LANE_W-1:0]]  = LINE_W'(dense_index >> LANE_W);
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < OUT_LANES; lane++) begin
        line_ok[slot][lane] = ram_addr_q[slot][lane] == expect_line[slot][lane];
        data_ok[slot][lane] = ram_dense_q[slot][lane] ? ram_dense_wdata_q ==
            widen(dense_data_q[FLAT_WR_DELAY-1]) : ram_row_wdata_q[lane] == expect_row_data[lane];
      end
    end
  end

  // The write completing a row lands exactly at the formula
  logic [SLOTS-1:0] latency_ok;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      latency_ok[slot] = slot_state[slot] != SLOT_FILLING ||
          row_done[slot] == (slot_elapsed[slot] == slot_latency[slot]);
    end
  end

  always_comb begin : immediate
    if (rst_n) begin
      // Pairs in place
      if (row_valid) begin
        a_pair_lane : assert (lane_pair_ok == '1);
        a_pair_owner : assert (slot_state[row_slot] == SLOT_FILLING);
      end
      if (dense_valid) begin
        a_pair_dense_index :
        assert (POS_W'(dense_index) < slot_dim[dense_owner] &&
                slot_state[dense_owner] == SLOT_FILLING);
      end
      a_pair_no_clash : assert ((expect_row & expect_dense) == '0);
      a_pair_write_set : assert (buffer_write == (expect_row | expect_dense));
      a_pair_write_kind : assert ((buffer_write & ram_dense_q) == expect_dense);
      a_pair_write_line : assert ((buffer_write & ~line_ok) == '0);
      a_pair_write_data : assert ((buffer_write & ~data_ok) == '0);
      a_pair_once : assert (write_twice == '0 && write_outside == '0);

      // Latency of the last write
      a_latency : assert (latency_ok == '1);

      // Slots written only between reservation and completion
      if (spad_ia_start_valid) begin
        a_slot_start_free : assert (slot_state[start_slot] == SLOT_FREE);
      end
      if (settled_q) begin
        a_slot_free_level : assert (flat_spad_slot_free == (slot_state[start_slot] == SLOT_FREE));
      end
      a_slot_write_filling : assert (write_idle == '0);
      if (slot_state[handover_slot] == SLOT_FULL) begin
        a_slot_handover_prompt :
        assert (flat_ow_sample_valid && flat_ow_sample.slot == handover_slot);
      end
      if (flat_ow_sample_valid) begin
        a_slot_handover_full :
        assert (flat_ow_sample.slot == handover_slot &&
                slot_state[handover_slot] == SLOT_FULL &&
                FEAT_CNT_W'(flat_ow_sample.sample.meta.last_feature) + FEAT_CNT_W'(1) ==
                slot_features[handover_slot]);
      end
      if (ow_flat_rd_valid) begin
        a_slot_read_handed :
        assert (slot_state[ow_flat_rd_slot] == SLOT_HANDED &&
                BEATS_W'(ow_flat_rd_beat) == slot_beats_asked[ow_flat_rd_slot] &&
                slot_beats_asked[ow_flat_rd_slot] < slot_beats[ow_flat_rd_slot]);
      end
      if (flat_ow_rd_valid) begin
        a_slot_read_back : assert (slot_beats_back[read_slot] < slot_beats_asked[read_slot]);
      end
      if (ow_flat_free_valid) begin
        a_slot_free_read_out :
        assert (slot_state[ow_flat_free_slot] == SLOT_HANDED &&
                slot_beats_back[ow_flat_free_slot] == slot_beats[ow_flat_free_slot]);
      end
    end
  end

`ifndef FORMAL
  // Same properties in concurrent form for simulation
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Pairs in place
  a_pair_lane :
  assert property (row_valid |-> lane_pair_ok == '1)
  else $error("fml_flat_chk: row %0d lane outside i < j < F, lanes %b", row_i, lane_pair_ok);

  a_pair_owner :
  assert property (row_valid |-> slot_state[row_slot] == SLOT_FILLING)
  else $error("fml_flat_chk: row %0d written into slot %0d, which is not filling", row_i, row_slot);

  a_pair_dense_index :
  assert property (dense_valid |->
      POS_W'(dense_index) < slot_dim[dense_owner] && slot_state[dense_owner] == SLOT_FILLING)
  else $error("fml_flat_chk: dense element %0d outside D or its slot", dense_index);

  a_pair_no_clash :
  assert property ((expect_row & expect_dense) == '0)
  else $error("fml_flat_chk: row and dense element due in the same lane");

  a_pair_write_set :
  assert property (buffer_write == (expect_row | expect_dense))
  else
    $error(
        "fml_flat_chk: buffer writes %h, expected rows %h and dense %h",
        buffer_write,
        expect_row,
        expect_dense
    );

  a_pair_write_kind :
  assert property ((buffer_write & ram_dense_q) == expect_dense)
  else $error("fml_flat_chk: dense flags %h, expected %h", buffer_write & ram_dense_q, expect_dense);

  a_pair_write_line :
  assert property ((buffer_write & ~line_ok) == '0)
  else $error("fml_flat_chk: buffer write to the wrong line, lanes %h", buffer_write & ~line_ok);

  a_pair_write_data :
  assert property ((buffer_write & ~data_ok) == '0)
  else $error("fml_flat_chk: buffer write with the wrong data, lanes %h", buffer_write & ~data_ok);

  a_pair_once :
  assert property (write_twice == '0 && write_outside == '0)
  else $error("fml_flat_chk: position written twice or outside the row");

  // Latency of the last write
  a_latency :
  assert property (latency_ok == '1)
  else $error("fml_flat_chk: row of slot %0d complete off the latency formula", latency_ok);

  // Slots written only between reservation and completion
  a_slot_start_free :
  assert property (spad_ia_start_valid |-> slot_state[start_slot] == SLOT_FREE)
  else $error("fml_flat_chk: sample started into slot %0d before it was read out", start_slot);

  a_slot_free_level :
  assert property (settled_q |-> flat_spad_slot_free == (slot_state[start_slot] == SLOT_FREE))
  else $error("fml_flat_chk: slot free level %0b for slot %0d", flat_spad_slot_free, start_slot);

  a_slot_write_filling :
  assert property (write_idle == '0)
  else $error("fml_flat_chk: write into a slot that is not filling");

  a_slot_handover_prompt :
  assert property (slot_state[handover_slot] == SLOT_FULL |->
      flat_ow_sample_valid && flat_ow_sample.slot == handover_slot)
  else $error("fml_flat_chk: full slot %0d not offered to the writer", handover_slot);

  a_slot_handover_full :
  assert property (flat_ow_sample_valid |->
      flat_ow_sample.slot == handover_slot && slot_state[handover_slot] == SLOT_FULL &&
      FEAT_CNT_W'(flat_ow_sample.sample.meta.last_feature) + FEAT_CNT_W'(1) ==
      slot_features[handover_slot])
  else $error("fml_flat_chk: slot %0d offered before its row is complete", flat_ow_sample.slot);

  a_slot_read_handed :
  assert property (ow_flat_rd_valid |->
      slot_state[ow_flat_rd_slot] == SLOT_HANDED &&
      BEATS_W'(ow_flat_rd_beat) == slot_beats_asked[ow_flat_rd_slot] &&
      slot_beats_asked[ow_flat_rd_slot] < slot_beats[ow_flat_rd_slot])
  else
    $error(
        "fml_flat_chk: read of slot %0d beat %0d out of order", ow_flat_rd_slot, ow_flat_rd_beat
    );

  a_slot_read_back :
  assert property (flat_ow_rd_valid |-> slot_beats_back[read_slot] < slot_beats_asked[read_slot])
  else $error("fml_flat_chk: read response with no read");

  a_slot_free_read_out :
  assert property (ow_flat_free_valid |->
      slot_state[ow_flat_free_slot] == SLOT_HANDED &&
      slot_beats_back[ow_flat_free_slot] == slot_beats[ow_flat_free_slot])
  else $error("fml_flat_chk: slot %0d freed before every beat was read", ow_flat_free_slot);
`endif

endmodule

bind fsh_flat fml_flat_chk #(
    .ARRAY_N(ARRAY_N),
    .D_MAX  (D_MAX),
    .F_MAX  (F_MAX)
) u_fml_flat_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .spad_ia_start_valid (spad_ia_start_valid),
    .spad_ia_start       (spad_ia_start),
    .flat_spad_slot_free (flat_spad_slot_free),
    .ia_flat_start_valid (ia_flat_start_valid),
    .ia_flat_row_valid   (ia_flat_row_valid),
    .ia_flat_row_feature (ia_flat_row_feature),
    .ia_flat_row_col     (ia_flat_row_col),
    .ia_flat_row_mask    (ia_flat_row_mask),
    .ia_flat_row_data    (ia_flat_row_data),
    .ia_flat_dense_valid (ia_flat_dense_valid),
    .ia_flat_dense_index (ia_flat_dense_index),
    .ia_flat_dense_data  (ia_flat_dense_data),
    .ia_flat_done_valid  (ia_flat_done_valid),
    .flat_ow_sample_valid(flat_ow_sample_valid),
    .ow_flat_sample_ready(ow_flat_sample_ready),
    .flat_ow_sample      (flat_ow_sample),
    .ow_flat_rd_valid    (ow_flat_rd_valid),
    .ow_flat_rd_slot     (ow_flat_rd_slot),
    .ow_flat_rd_beat     (ow_flat_rd_beat),
    .flat_ow_rd_valid    (flat_ow_rd_valid),
    .ow_flat_free_valid  (ow_flat_free_valid),
    .ow_flat_free_slot   (ow_flat_free_slot),
    .ram_en_q            (ram_en_q),
    .ram_we_q            (ram_we_q),
    .ram_dense_q         (ram_dense_q),
    .ram_addr_q          (ram_addr_q),
    .ram_row_wdata_q     (ram_row_wdata_q),
    .ram_dense_wdata_q   (ram_dense_wdata_q)
);
