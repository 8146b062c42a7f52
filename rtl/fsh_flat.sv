// Flatten unit and output buffer

module fsh_flat
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int D_MAX   = DEFAULT_D_MAX,
    parameter int F_MAX   = DEFAULT_F_MAX
) (
    input logic clk,
    input logic rst_n,

    // Slot reservation and stream start. The final status comes with the
    // done token, and the checker compares the stream start with the slot.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    spad_ia_start_valid,
    input  sample_t spad_ia_start,
    output logic    flat_spad_slot_free,
    input  logic    ia_flat_start_valid,
    input  sample_t ia_flat_start,
    /* verilator lint_on UNUSEDSIGNAL */

    // Interaction array
    input logic                    ia_flat_row_valid,
    input logic   [    FEAT_W-1:0] ia_flat_row_feature,
    input logic   [    FEAT_W-1:0] ia_flat_row_col,
    input logic   [   ARRAY_N-1:0] ia_flat_row_mask,
    input logic   [ARRAY_N*32-1:0] ia_flat_row_data,
    input logic                    ia_flat_dense_valid,
    input logic   [           7:0] ia_flat_dense_index,
    input logic   [          15:0] ia_flat_dense_data,
    input logic                    ia_flat_done_valid,
    input sstat_t                  ia_flat_done,

    // Output writer
    output logic                      flat_ow_sample_valid,
    input  logic                      ow_flat_sample_ready,
    output osample_t                  flat_ow_sample,
    input  logic                      ow_flat_rd_valid,
    input  logic                      ow_flat_rd_slot,
    input  logic     [OUT_BEAT_W-1:0] ow_flat_rd_beat,
    output logic                      flat_ow_rd_valid,
    output logic     [AXI_DATA_W-1:0] flat_ow_rd_data,
    input  logic                      ow_flat_free_valid,
    input  logic                      ow_flat_free_slot
);

  localparam int SLOTS = 2;
  localparam int LANE_W = $clog2(OUT_LANES);
  localparam int RAM_DEPTH = OUT_SLOT_WORDS / OUT_LANES;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int POS_W = $clog2(OUT_SLOT_WORDS);
  localparam int FEATURES_W = FEAT_W + 1;
  localparam int TRIANGLE_ROWS = (1 << FEAT_W) + 1;
  localparam int HALF_BITS = AXI_DATA_W / 2;

  if (ARRAY_N > OUT_LANES || F_MAX > (1 << FEAT_W) || D_MAX > 256 ||
      D_MAX + F_MAX * (F_MAX - 1) / 2 > OUT_SLOT_WORDS) begin : g_size_check
    $error(
        "fsh_flat: ARRAY_N %0d, D_MAX %0d or F_MAX %0d does not fit the output slot",
        ARRAY_N,
        D_MAX,
        F_MAX
    );
  end

  if (OUT_LANES * 32 != AXI_DATA_W || OUT_BEAT_W > RAM_ADDR_W) begin : g_line_check
    $error("fsh_flat: a buffer line must be one write beat");
  end

  typedef logic [TRIANGLE_ROWS-1:0][POS_W-1:0] triangle_t;

  // Triangular numbers n(n+1)/2, a constant table
  function automatic triangle_t triangle_table();
    triangle_t values;
    for (int n = 0; n < TRIANGLE_ROWS; n++) begin
      values[n] = POS_W'(n * (n + 1) / 2);
    end
    return values;
  endfunction

  localparam triangle_t TRIANGLE = triangle_table();

  // Lanes of a buffer line that hold elements below the row length
  function automatic logic [OUT_LANES-1:0] line_lanes(logic [RAM_ADDR_W-1:0] line,
                                                      logic [POS_W-1:0] elems);
    logic [POS_W-LANE_W-1:0] full_lines;
    full_lines = elems[POS_W-1:LANE_W];
    if ((POS_W - LANE_W)'(line) < full_lines) begin
      return '1;
    end else if ((POS_W - LANE_W)'(line) == full_lines) begin
      return (OUT_LANES'(1) << elems[LANE_W-1:0]) - OUT_LANES'(1);
    end
    return '0;
  endfunction

  // Slot reservation

  logic [SLOTS-1:0] slot_busy_d;
  logic [SLOTS-1:0] slot_busy_q;
  logic res_slot_d;
  logic res_slot_q;
  logic slot_free_q;

  always_comb begin
    slot_busy_d = slot_busy_q;
    if (ow_flat_free_valid) begin
      slot_busy_d[ow_flat_free_slot] = 1'b0;
    end
    if (spad_ia_start_valid) begin
      slot_busy_d[res_slot_q] = 1'b1;
    end
  end

  assign res_slot_d = res_slot_q ^ spad_ia_start_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      res_slot_q  <= 1'b0;
      slot_free_q <= 1'b0;
    end else begin
      slot_busy_q <= slot_busy_d;
      res_slot_q  <= res_slot_d;
      slot_free_q <= !slot_busy_d[res_slot_d];
    end
  end

  assign flat_spad_slot_free = slot_free_q;

  // Sample description per slot

  smeta_t slot_meta_q[SLOTS];
  logic setup_valid_q;
  logic setup_slot_q;
  logic [FEATURES_W-1:0] slot_features_q[SLOTS];
  logic [POS_W-1:0] slot_first_pair_q[SLOTS];
  logic [POS_W-1:0] slot_elems_q[SLOTS];
  logic setup_dense_first;
  logic [DIM_W-1:0] setup_dim;
  logic [FEAT_W-1:0] setup_last_feature;
  logic [POS_W-1:0] setup_first_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q <= 1'b0;
    end else begin
      setup_valid_q <= spad_ia_start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (spad_ia_start_valid) begin
      slot_meta_q[res_slot_q] <= spad_ia_start.meta;
      setup_slot_q <= res_slot_q;
    end
  end

  // Derive F, the first pair position and the row length a cycle later
  assign setup_dense_first = slot_meta_q[setup_slot_q].dense_first;
  assign setup_dim = slot_meta_q[setup_slot_q].dim;
  assign setup_last_feature = slot_meta_q[setup_slot_q].last_feature;
  assign setup_first_pair = setup_dense_first ?
      (POS_W'(setup_dim) + POS_W'(1)) * POS_W'(DIM_STEP) : '0;

  always_ff @(posedge clk) begin
    if (setup_valid_q) begin
      slot_features_q[setup_slot_q] <= FEATURES_W'(setup_last_feature) + FEATURES_W'(1);
      slot_first_pair_q[setup_slot_q] <= setup_first_pair;
      slot_elems_q[setup_slot_q] <= TRIANGLE[setup_last_feature] + setup_first_pair;
    end
  end

  // Sample order of the three input streams

  logic stream_next_q;
  logic stream_cur_q;
  logic dense_slot;
  logic row_slot_q;

  assign dense_slot = ia_flat_start_valid ? stream_next_q : stream_cur_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_next_q <= 1'b0;
      stream_cur_q  <= 1'b0;
      row_slot_q    <= 1'b0;
    end else begin
      if (ia_flat_start_valid) begin
        stream_next_q <= !stream_next_q;
        stream_cur_q  <= stream_next_q;
      end
      if (ia_flat_done_valid) begin
        row_slot_q <= !row_slot_q;
      end
    end
  end

  // Row position, stage 1

  logic [POS_W-1:0] row_base;
  logic row_valid_s1;
  logic row_slot_s1;
  logic [POS_W-1:0] row_base_s1;
  logic [OUT_LANES-1:0] row_mask_s1;
  logic [AXI_DATA_W-1:0] row_data_s1;
  logic dense_valid_s1;
  logic dense_slot_s1;
  logic [7:0] dense_index_s1;
  logic [31:0] dense_data_s1;
  logic [31:0] dense_wide;
  logic done_valid_s1;
  logic done_slot_s1;
  sstat_t done_stat_s1;

  // Pair (i, j) sits at P0 + i*F - (i+1)(i+2)/2 + j, so lane 0 of the row is
  // at that value with j = col. It is -1 for i = col = 0, a masked lane, and
  // the arithmetic wraps modulo the slot size.
  assign row_base = POS_W'(ia_flat_row_feature) * POS_W'(slot_features_q[row_slot_q]) +
      slot_first_pair_q[row_slot_q] + POS_W'(ia_flat_row_col) -
      TRIANGLE[FEATURES_W'(ia_flat_row_feature)+FEATURES_W'(1)];

  fsh_bf16_to_fp32 u_dense_wide (
      .bf16(ia_flat_dense_data),
      .fp32(dense_wide)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s1   <= 1'b0;
      dense_valid_s1 <= 1'b0;
      done_valid_s1  <= 1'b0;
    end else begin
      row_valid_s1   <= ia_flat_row_valid;
      dense_valid_s1 <= ia_flat_dense_valid && slot_meta_q[dense_slot].dense_first;
      done_valid_s1  <= ia_flat_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ia_flat_row_valid) begin
      row_slot_s1 <= row_slot_q;
      row_base_s1 <= row_base;
      row_mask_s1 <= OUT_LANES'(ia_flat_row_mask);
      row_data_s1 <= AXI_DATA_W'(ia_flat_row_data);
    end
    if (ia_flat_dense_valid) begin
      dense_slot_s1  <= dense_slot;
      dense_index_s1 <= ia_flat_dense_index;
      dense_data_s1  <= dense_wide;
    end
    if (ia_flat_done_valid) begin
      done_slot_s1 <= row_slot_q;
      done_stat_s1 <= ia_flat_done;
    end
  end

  // Rotate the row onto the lanes, stage 2

  logic [LANE_W-1:0] lane_pick[OUT_LANES];
  logic [OUT_LANES-1:0] row_hit;
  logic [RAM_ADDR_W-1:0] row_addr[OUT_LANES];
  logic [31:0] row_lane_data[OUT_LANES];
  logic [RAM_ADDR_W-1:0] row_line;
  logic [LANE_W-1:0] row_offset;
  logic [LANE_W-1:0] dense_lane;
  logic [RAM_ADDR_W-1:0] dense_addr;

  assign row_offset = row_base_s1[LANE_W-1:0];
  assign row_line   = row_base_s1[LANE_W+:RAM_ADDR_W];
  assign dense_lane = dense_index_s1[LANE_W-1:0];
  assign dense_addr = RAM_ADDR_W'(dense_index_s1[7:LANE_W]);

  always_comb begin
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      lane_pick[lane] = LANE_W'(lane) - row_offset;
      row_hit[lane] = row_valid_s1 && row_mask_s1[lane_pick[lane]];
      row_addr[lane] = row_line + RAM_ADDR_W'(LANE_W'(lane) < row_offset);
      row_lane_data[lane] = row_data_s1[32*lane_pick[lane]+:32];
    end
  end

  // Read requests

  logic rd_bf16;
  logic [RAM_ADDR_W-1:0] rd_line_first;
  logic [RAM_ADDR_W-1:0] rd_line_second;
  logic rd_valid_s1;
  logic rd_valid_s2;
  logic rd_valid_s3;
  logic rd_slot_s1;
  logic rd_slot_s2;
  logic rd_slot_s3;
  logic rd_bf16_s1;
  logic rd_bf16_s2;
  logic rd_bf16_s3;
  logic [RAM_ADDR_W-1:0] rd_line_second_s1;
  logic [OUT_LANES-1:0] rd_lanes_first_s1;
  logic [OUT_LANES-1:0] rd_lanes_first_s2;
  logic [OUT_LANES-1:0] rd_lanes_second_s1;
  logic [OUT_LANES-1:0] rd_lanes_second_s2;
  logic [OUT_LANES-1:0] rd_lanes_second_s3;
  logic rd_second_valid;

  // A BF16 beat is two lines, read in two cycles
  assign rd_bf16 = slot_meta_q[ow_flat_rd_slot].out_bf16;
  assign rd_line_first = rd_bf16 ? {ow_flat_rd_beat[RAM_ADDR_W-2:0], 1'b0} :
      RAM_ADDR_W'(ow_flat_rd_beat);
  assign rd_line_second = {ow_flat_rd_beat[RAM_ADDR_W-2:0], 1'b1};
  assign rd_second_valid = rd_valid_s1 && rd_bf16_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      rd_valid_s3 <= 1'b0;
    end else begin
      rd_valid_s1 <= ow_flat_rd_valid;
      rd_valid_s2 <= rd_valid_s1;
      rd_valid_s3 <= rd_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (ow_flat_rd_valid) begin
      rd_slot_s1 <= ow_flat_rd_slot;
      rd_bf16_s1 <= rd_bf16;
      rd_line_second_s1 <= rd_line_second;
      rd_lanes_first_s1 <= line_lanes(rd_line_first, slot_elems_q[ow_flat_rd_slot]);
      rd_lanes_second_s1 <= line_lanes(rd_line_second, slot_elems_q[ow_flat_rd_slot]);
    end
    if (rd_valid_s1) begin
      rd_slot_s2 <= rd_slot_s1;
      rd_bf16_s2 <= rd_bf16_s1;
      rd_lanes_first_s2 <= rd_lanes_first_s1;
      rd_lanes_second_s2 <= rd_lanes_second_s1;
    end
    if (rd_valid_s2) begin
      rd_slot_s3 <= rd_slot_s2;
      rd_bf16_s3 <= rd_bf16_s2;
      rd_lanes_second_s3 <= rd_lanes_second_s2;
    end
  end

  // Buffer RAMs, every input from a flop

  logic [SLOTS-1:0][OUT_LANES-1:0] ram_en_q;
  logic [SLOTS-1:0][OUT_LANES-1:0] ram_we_q;
  logic [SLOTS-1:0][OUT_LANES-1:0] ram_dense_q;
  logic [RAM_ADDR_W-1:0] ram_addr_q[SLOTS][OUT_LANES];
  logic [31:0] ram_row_wdata_q[OUT_LANES];
  logic [31:0] ram_dense_wdata_q;
  logic [31:0] ram_rdata[SLOTS][OUT_LANES];
  logic [SLOTS-1:0][OUT_LANES-1:0] ram_row_wr;
  logic [SLOTS-1:0][OUT_LANES-1:0] ram_dense_wr;
  logic [SLOTS-1:0][OUT_LANES-1:0] ram_rd_first;
  logic [SLOTS-1:0][OUT_LANES-1:0] ram_rd_second;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < OUT_LANES; lane++) begin
        ram_row_wr[slot][lane] = row_hit[lane] && row_slot_s1 == 1'(slot);
        ram_dense_wr[slot][lane] = dense_valid_s1 && dense_slot_s1 == 1'(slot) &&
            dense_lane == LANE_W'(lane);
        ram_rd_first[slot][lane] = ow_flat_rd_valid && ow_flat_rd_slot == 1'(slot);
        ram_rd_second[slot][lane] = rd_second_valid && rd_slot_s1 == 1'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en_q <= '0;
      ram_we_q <= '0;
    end else begin
      ram_en_q <= ram_row_wr | ram_dense_wr | ram_rd_first | ram_rd_second;
      ram_we_q <= ram_row_wr | ram_dense_wr;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < OUT_LANES; lane++) begin
        if (ram_row_wr[slot][lane]) begin
          ram_addr_q[slot][lane] <= row_addr[lane];
        end else if (ram_dense_wr[slot][lane]) begin
          ram_addr_q[slot][lane] <= dense_addr;
        end else if (ram_rd_first[slot][lane]) begin
          ram_addr_q[slot][lane] <= rd_line_first;
        end else if (ram_rd_second[slot][lane]) begin
          ram_addr_q[slot][lane] <= rd_line_second_s1;
        end
        if (ram_row_wr[slot][lane] || ram_dense_wr[slot][lane]) begin
          ram_dense_q[slot][lane] <= ram_dense_wr[slot][lane];
        end
      end
    end
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      if (row_hit[lane]) begin
        ram_row_wdata_q[lane] <= row_lane_data[lane];
      end
    end
    if (dense_valid_s1) begin
      ram_dense_wdata_q <= dense_data_s1;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar lane = 0; lane < OUT_LANES; lane++) begin : g_lane
      fsh_ram_sp #(
          .WIDTH(32),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ram_en_q[slot][lane]),
          .we   (ram_we_q[slot][lane]),
          .addr (ram_addr_q[slot][lane]),
          .wdata(ram_dense_q[slot][lane] ? ram_dense_wdata_q : ram_row_wdata_q[lane]),
          .rdata(ram_rdata[slot][lane])
      );
    end
  end

  // Read data, line masked to the row and converted for BF16 rows

  logic line_second;
  logic line_slot;
  logic [OUT_LANES-1:0] line_lanes_in;
  logic [AXI_DATA_W-1:0] line_data;
  logic [HALF_BITS-1:0] line_bf16;
  logic [AXI_DATA_W-1:0] rd_line_q;
  logic flat_ow_rd_valid_q;
  logic [AXI_DATA_W-1:0] flat_ow_rd_data_q;

  // The second line of a BF16 beat arrives a cycle after the first, and no
  // request follows a BF16 request directly, so one line arrives per cycle.
  assign line_second = rd_valid_s3 && rd_bf16_s3;
  assign line_slot = line_second ? rd_slot_s3 : rd_slot_s2;
  assign line_lanes_in = line_second ? rd_lanes_second_s3 : rd_lanes_first_s2;

  always_comb begin
    for (int lane = 0; lane < OUT_LANES; lane++) begin
      line_data[32*lane+:32] = line_lanes_in[lane] ? ram_rdata[line_slot][lane] : '0;
    end
  end

  for (genvar lane = 0; lane < OUT_LANES; lane++) begin : g_bf16
    fsh_fp32_to_bf16 u_round (
        .fp32(line_data[32*lane+:32]),
        .bf16(line_bf16[16*lane+:16])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_valid_s2) begin
      rd_line_q <= rd_bf16_s2 ? AXI_DATA_W'(line_bf16) : line_data;
    end
    if (rd_valid_s3) begin
      flat_ow_rd_data_q <= rd_bf16_s3 ? {line_bf16, rd_line_q[HALF_BITS-1:0]} : rd_line_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flat_ow_rd_valid_q <= 1'b0;
    end else begin
      flat_ow_rd_valid_q <= rd_valid_s3;
    end
  end

  assign flat_ow_rd_valid = flat_ow_rd_valid_q;
  assign flat_ow_rd_data  = flat_ow_rd_data_q;

  // Hand the sample over once its last write has landed

  logic done_valid_s2;
  logic done_slot_s2;
  sstat_t done_stat_s2;
  osample_t handoff_push;

  // The checker reads the FIFO handshakes
  /* verilator lint_off UNUSEDSIGNAL */
  logic handoff_push_ready;
  logic [1:0] handoff_level;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_s2 <= 1'b0;
    end else begin
      done_valid_s2 <= done_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid_s1) begin
      done_slot_s2 <= done_slot_s1;
      done_stat_s2 <= done_stat_s1;
    end
  end

  assign handoff_push.slot = done_slot_s2;
  assign handoff_push.sample.meta = slot_meta_q[done_slot_s2];
  assign handoff_push.sample.stat = done_stat_s2;

  fsh_fifo #(
      .WIDTH($bits(osample_t)),
      .DEPTH(SLOTS)
  ) u_handoff_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(done_valid_s2),
      .push_ready(handoff_push_ready),
      .push_data (handoff_push),
      .pop_valid (flat_ow_sample_valid),
      .pop_ready (ow_flat_sample_ready),
      .pop_data  (flat_ow_sample),
      .level     (handoff_level)
  );

endmodule
