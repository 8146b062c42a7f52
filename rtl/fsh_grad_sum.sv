// Gradient flush row sum and hand-over

module fsh_grad_sum
  import fsh_pkg::*;
  import fsh_grad_flush_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ROW_BEATS_W-1:0] job_beats,

    // Landed rows in allocation order
    input  logic  row_valid,
    output logic  row_ready,
    input  srow_t row,

    // Landing buffer reads
    output logic                  land_rd_en,
    output logic [ RD_PORT_W-1:0] land_rd_port,
    output logic [    LAND_W-1:0] land_rd_beat,
    input  logic [AXI_DATA_W-1:0] land_rd_data,

    // Accumulator reads
    output logic                      acc_rd_en,
    output logic                      acc_rd_half,
    output logic [   GRAD_WORD_W-1:0] acc_rd_word,
    input  logic [GRAD_WORD_BITS-1:0] acc_rd_data,
    input  logic                      acc_rd_ue,

    // Last accumulator word of a group returned
    output logic half_done,
    output logic half_done_half,

    // Row outcome to the slot table
    output logic              retire_en,
    output logic [SLOT_W-1:0] retire_slot,
    output logic              write_en,
    output logic [SLOT_W-1:0] write_slot,
    input  logic              write_ready,

    // Rows not written
    output logic                report_valid,
    output logic [SAMPLE_W-1:0] report_sample,
    output logic [  FEAT_W-1:0] report_feature,
    output err_e                report_err,

    // Row writes
    output logic    grad_ow_beat_valid,
    input  logic    ow_grad_beat_ready,
    output gwbeat_t grad_ow_beat,

    output logic cnt_rows,
    output logic idle
);

  // Ring of finished beats, rows from their start to their hand-over, and
  // beats read ahead for the output writer
  localparam int RESULT_BEATS = 64;
  localparam int RESULT_W = $clog2(RESULT_BEATS);
  localparam int ROW_QUEUE = 16;
  localparam int OUT_DEPTH = 4;

  localparam int ACC_STAGE = GRAD_ACC_RD_LAT;
  localparam int ADD_STAGE = ACC_STAGE + 1;
  localparam int SUM_STAGE = ADD_STAGE + FP_ADD_STAGES;
  localparam int FREE_W = RESULT_W + 1;
  localparam int QUEUE_LEVEL_W = $clog2(ROW_QUEUE + 1);
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int BEAT_LANES = AXI_DATA_W / 32;
  localparam int WORD_BEATS = GRAD_LANES / BEAT_LANES;
  localparam int LANE_W = $clog2(WORD_BEATS);

  // One beat of a row on its way through the sum
  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 word;
    logic [LANE_W-1:0]    lane;
    logic                 half;
    logic                 group_last;
    logic [RD_PORT_W-1:0] port;
    logic [LAND_W-1:0]    land;
    logic [RESULT_W-1:0]  ring;
    logic                 ue;
  } sbeat_t;

  // Row waiting for hand-over
  typedef struct packed {
    logic [GRAD_TAG_ADDR_W-1:0]  addr;
    logic [SAMPLE_W-1:0] sample;
    logic [FEAT_W-1:0]           feature;
    logic                        poison;
    logic                        rd_err;
    logic [SLOT_W-1:0]           slot;
    logic [RESULT_W-1:0]         ring;
  } hrow_t;

  // Beat sequencer

  logic seq_valid_q;
  logic [GRAD_WORD_W-1:0] seq_word_q;
  logic seq_half_q;
  logic seq_group_last_q;
  logic [RD_PORT_W-1:0] seq_port_q;
  logic [LAND_W-1:0] seq_land_q;
  logic [ROW_BEATS_W-1:0] seq_beat_q;
  logic [RESULT_W-1:0] seq_ring_q;
  logic seq_last;
  logic row_take;
  logic [FREE_W-1:0] ring_free_q;
  logic [RESULT_W-1:0] ring_alloc_q;
  logic queue_push_ready;
  sbeat_t seq_beat;

  assign seq_last = seq_beat_q == job_beats - ROW_BEATS_W'(1);
  assign row_ready = (!seq_valid_q || seq_last) && (ring_free_q >= FREE_W'(job_beats)) &&
      queue_push_ready;
  assign row_take = row_valid && row_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid_q <= 1'b0;
    end else if (row_take) begin
      seq_valid_q <= 1'b1;
    end else if (seq_last) begin
      seq_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (row_take) begin
      seq_word_q       <= row.word;
      seq_half_q       <= row.half;
      seq_group_last_q <= row.group_last;
      seq_port_q       <= row.port;
      seq_land_q       <= row.land;
      seq_beat_q       <= '0;
      seq_ring_q       <= ring_alloc_q;
    end else if (seq_valid_q) begin
      seq_beat_q <= seq_beat_q + ROW_BEATS_W'(1);
    end
  end

  // Read a word every fourth beat of the row
  always_comb begin
    seq_beat.first = seq_beat_q == '0;
    seq_beat.last = seq_last;
    seq_beat.word = seq_beat_q[LANE_W-1:0] == '0;
    seq_beat.lane = seq_beat_q[LANE_W-1:0];
    seq_beat.half = seq_half_q;
    seq_beat.group_last = seq_group_last_q;
    seq_beat.port = seq_port_q;
    seq_beat.land = seq_land_q + LAND_W'(seq_beat_q);
    seq_beat.ring = seq_ring_q + RESULT_W'(seq_beat_q);
    seq_beat.ue = 1'b0;
  end

  assign acc_rd_en   = seq_valid_q && seq_beat.word;
  assign acc_rd_half = seq_half_q;
  assign acc_rd_word = seq_word_q + GRAD_WORD_W'(seq_beat_q >> LANE_W);

  // Beat pipeline

  logic [SUM_STAGE:1] stage_valid_q;
  sbeat_t [SUM_STAGE:1] stage_q;
  logic row_ue_q;
  logic acc_ue;
  logic [GRAD_WORD_BITS-1:0] word_q;
  logic [AXI_DATA_W-1:0] word_lanes;
  logic [AXI_DATA_W-1:0] beat_sum;

  // Gather the row's uncorrectable words as they return
  assign acc_ue = (stage_q[ACC_STAGE].first ? 1'b0 : row_ue_q) |
      (stage_q[ACC_STAGE].word & acc_rd_ue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[SUM_STAGE-1:1], seq_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    stage_q[1] <= seq_beat;
    for (int s = 2; s <= SUM_STAGE; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
    stage_q[ADD_STAGE].ue <= acc_ue;
    if (stage_valid_q[ACC_STAGE]) begin
      row_ue_q <= acc_ue;
    end
    if (stage_valid_q[ACC_STAGE] && stage_q[ACC_STAGE].word) begin
      word_q <= acc_rd_data;
    end
  end

  // Read the landed beat so it meets its accumulator lanes
  assign land_rd_en   = stage_valid_q[ACC_STAGE];
  assign land_rd_port = stage_q[ACC_STAGE].port;
  assign land_rd_beat = stage_q[ACC_STAGE].land;

  assign word_lanes   = word_q[stage_q[ADD_STAGE].lane*AXI_DATA_W+:AXI_DATA_W];

  for (genvar lane = 0; lane < BEAT_LANES; lane++) begin : g_lane
    fsh_fp32_add u_add (
        .clk(clk),
        .en (1'b1),
        .a  (land_rd_data[lane*32+:32]),
        .b  (word_lanes[lane*32+:32]),
        .sum(beat_sum[lane*32+:32])
    );
  end : g_lane

  // Free the half once its last word has returned
  logic half_done_q;
  logic half_done_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_done_q <= 1'b0;
    end else begin
      half_done_q <= stage_valid_q[ACC_STAGE] && stage_q[ACC_STAGE].last &&
          stage_q[ACC_STAGE].group_last;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[ACC_STAGE]) begin
      half_done_half_q <= stage_q[ACC_STAGE].half;
    end
  end

  assign half_done = half_done_q;
  assign half_done_half = half_done_half_q;

  // Finished beats and rows

  logic ring_rd_en;
  logic [RESULT_W-1:0] ring_rd_addr;
  logic [AXI_DATA_W-1:0] ring_rd_data;
  logic verdict_push;
  logic verdict_valid;
  logic verdict_ue;
  logic queue_valid;
  hrow_t queue_head;
  hrow_t queue_row;
  logic queue_pop;
  // Queue levels are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  logic [QUEUE_LEVEL_W-1:0] verdict_level;
  /* verilator lint_on UNUSEDSIGNAL */

  fsh_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RESULT_BEATS)
  ) u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (stage_valid_q[SUM_STAGE]),
      .wr_addr(stage_q[SUM_STAGE].ring),
      .wr_data(beat_sum),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data)
  );

  always_comb begin
    queue_row.addr    = row.addr;
    queue_row.sample  = row.sample;
    queue_row.feature = row.feature;
    queue_row.poison  = row.poison;
    queue_row.rd_err  = row.rd_err;
    queue_row.slot    = row.slot;
    queue_row.ring    = ring_alloc_q;
  end

  fsh_fifo #(
      .WIDTH($bits(hrow_t)),
      .DEPTH(ROW_QUEUE)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(row_take),
      .push_ready(queue_push_ready),
      .push_data (queue_row),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .level     (queue_level)
  );

  // A row's verdict follows its last beat into the ring
  assign verdict_push = stage_valid_q[SUM_STAGE] && stage_q[SUM_STAGE].last;

  /* verilator lint_off PINCONNECTEMPTY */
  fsh_fifo #(
      .WIDTH(1),
      .DEPTH(ROW_QUEUE)
  ) u_verdict (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(verdict_push),
      .push_ready(),
      .push_data (stage_q[SUM_STAGE].ue),
      .pop_valid (verdict_valid),
      .pop_ready (queue_pop),
      .pop_data  (verdict_ue),
      .level     (verdict_level)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Hand-over

  logic head_valid;
  logic head_bad;
  logic head_drop;
  logic head_go;
  logic head_last;
  logic [ROW_BEATS_W-1:0] head_beat_q;
  logic [OUT_LEVEL_W-1:0] out_count_q;
  logic out_credit;
  logic out_push;
  logic [GRAD_TAG_ADDR_W-1:0] out_addr_q;
  logic [SAMPLE_W-1:0] out_sample_q;
  logic [FEAT_W-1:0] out_feature_q;
  logic out_first_q;
  logic out_last_q;
  gwbeat_t out_beat;
  logic out_pop;
  // The output queue is paced by out_count_q
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  logic [OUT_LEVEL_W-1:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_valid = queue_valid && verdict_valid;
  assign head_bad = queue_head.rd_err || queue_head.poison || verdict_ue;
  assign head_last = head_beat_q == job_beats - ROW_BEATS_W'(1);
  assign out_credit = out_count_q < OUT_LEVEL_W'(OUT_DEPTH);

  // Drop a failed row whole, before any beat of it is written
  assign head_drop = head_valid && head_bad && (head_beat_q == '0);

  // Register the row write at its first beat, so the table is never full
  // of rows the output writer has not seen
  assign head_go = head_valid && !head_bad && out_credit && ((head_beat_q != '0) || write_ready);
  assign queue_pop = head_drop || (head_go && head_last);

  assign ring_rd_en = head_go;
  assign ring_rd_addr = queue_head.ring + RESULT_W'(head_beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_beat_q <= '0;
    end else if (head_go) begin
      head_beat_q <= head_last ? '0 : head_beat_q + ROW_BEATS_W'(1);
    end
  end

  assign write_en   = head_go && (head_beat_q == '0);
  assign write_slot = queue_head.slot;

  // Reserve ring space at the row's start, free it as it leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_free_q  <= FREE_W'(RESULT_BEATS);
      ring_alloc_q <= '0;
    end else begin
      if (row_take) begin
        ring_alloc_q <= ring_alloc_q + RESULT_W'(job_beats);
      end
      ring_free_q <= ring_free_q - (row_take ? FREE_W'(job_beats) : '0) +
          (head_go ? FREE_W'(1) : '0) + (head_drop ? FREE_W'(job_beats) : '0);
    end
  end

  // Report and retire the dropped row
  logic report_valid_q;
  logic [SAMPLE_W-1:0] report_sample_q;
  logic [FEAT_W-1:0] report_feature_q;
  err_e report_err_q;
  logic [SLOT_W-1:0] report_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= head_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_drop) begin
      report_sample_q  <= queue_head.sample;
      report_feature_q <= queue_head.feature;
      report_err_q     <= queue_head.rd_err ? ERR_RD : ERR_ECC_UE;
      report_slot_q    <= queue_head.slot;
    end
  end

  assign report_valid = report_valid_q;
  assign report_sample = report_sample_q;
  assign report_feature = report_feature_q;
  assign report_err = report_err_q;
  assign retire_en = report_valid_q;
  assign retire_slot = report_slot_q;

  // Beats to the output writer, one ring read ahead of the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_push <= 1'b0;
    end else begin
      out_push <= head_go;
    end
  end

  always_ff @(posedge clk) begin
    if (head_go) begin
      out_addr_q    <= queue_head.addr;
      out_sample_q  <= queue_head.sample;
      out_feature_q <= queue_head.feature;
      out_first_q   <= head_beat_q == '0;
      out_last_q    <= head_last;
    end
  end

  always_comb begin
    out_beat.addr    = {out_addr_q, 6'b000000};
    out_beat.beats   = job_beats;
    out_beat.sample  = out_sample_q;
    out_beat.feature = out_feature_q;
    out_beat.first   = out_first_q;
    out_beat.last    = out_last_q;
    out_beat.data    = ring_rd_data;
  end

  assign out_pop = grad_ow_beat_valid && ow_grad_beat_ready;

  fsh_fifo #(
      .WIDTH($bits(gwbeat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_beat),
      .pop_valid (grad_ow_beat_valid),
      .pop_ready (ow_grad_beat_ready),
      .pop_data  (grad_ow_beat),
      .level     (out_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
    end else begin
      out_count_q <= out_count_q + (head_go ? OUT_LEVEL_W'(1) : '0) -
          (out_pop ? OUT_LEVEL_W'(1) : '0);
    end
  end

  assign cnt_rows = out_pop && grad_ow_beat.first;

  assign idle = !seq_valid_q && (stage_valid_q == '0) && !queue_valid && (out_count_q == '0) &&
      !report_valid_q && !half_done_q;

endmodule
