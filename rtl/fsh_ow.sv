// Output writer

module fsh_ow
  import fsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs in ring order
    input  logic cmd_ow_job_valid,
    output logic ow_cmd_job_ready,
    input  job_t cmd_ow_job,

    // Flatten unit
    input  logic                      flat_ow_sample_valid,
    output logic                      ow_flat_sample_ready,
    input  osample_t                  flat_ow_sample,
    output logic                      ow_flat_rd_valid,
    output logic                      ow_flat_rd_slot,
    output logic     [OUT_BEAT_W-1:0] ow_flat_rd_beat,
    input  logic                      flat_ow_rd_valid,
    input  logic     [AXI_DATA_W-1:0] flat_ow_rd_data,
    output logic                      ow_flat_free_valid,
    output logic                      ow_flat_free_slot,

    // Gradient unit rows and job status
    input  logic    grad_ow_beat_valid,
    output logic    ow_grad_beat_ready,
    input  gwbeat_t grad_ow_beat,
    input  logic    grad_ow_end_valid,
    output logic    ow_grad_end_ready,
    input  gend_t   grad_ow_end,
    output logic    ow_grad_row_done,

    // Write master
    output logic                  m_axi_wr_awvalid,
    input  logic                  m_axi_wr_awready,
    output logic [    ADDR_W-1:0] m_axi_wr_awaddr,
    output logic [  AXI_ID_W-1:0] m_axi_wr_awid,
    output logic [ AXI_LEN_W-1:0] m_axi_wr_awlen,
    output logic [           2:0] m_axi_wr_awsize,
    output logic [           1:0] m_axi_wr_awburst,
    output logic                  m_axi_wr_wvalid,
    input  logic                  m_axi_wr_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wr_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wr_wstrb,
    output logic                  m_axi_wr_wlast,
    input  logic                  m_axi_wr_bvalid,
    output logic                  m_axi_wr_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_wr_bid,
    input  logic [           1:0] m_axi_wr_bresp,

    // Job ends and stray responses
    output logic                ow_cmd_end_valid,
    output jend_t               ow_cmd_end,
    input  logic  [STAMP_W-1:0] cmd_ow_cycle,
    output logic                ow_cmd_stray
);

  localparam int LEN_W = $clog2(WR_BURST_MAX);
  localparam int SPAN_W = LEN_W + 1;
  localparam int SEQ_W = $clog2(WR_OUTSTANDING) + 1;
  localparam int ELEMS_W = $clog2(OUT_SLOT_WORDS);
  localparam int PAGE_W = $clog2(PAGE_BEATS) + 1;
  localparam int W_DEPTH = 8;
  localparam int W_LEVEL_W = $clog2(W_DEPTH + 1);
  localparam int JOB_FIFO_LEVEL_W = $clog2(MAX_JOBS + 1);
  localparam int INFO_LEVEL_W = $clog2(WR_OUTSTANDING + 1);
  localparam int AW_DEPTH = 2;
  localparam int CMD_DEPTH = 4;

  // Cover the credit loop from a read decision to the W handshake that ends it
  if (W_DEPTH < FLAT_RD_LAT + 3) begin : g_depth_check
    $error("fsh_ow: W buffer of %0d beats cannot stream at read latency %0d", W_DEPTH, FLAT_RD_LAT);
  end

  typedef enum logic [2:0] {
    ROW_IDLE,
    ROW_SETUP,
    ROW_WAIT,
    ROW_BURST,
    ROW_GRAD,
    ROW_END
  } row_state_e;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
  } aw_t;

  typedef struct packed {
    logic                  slot;
    logic [OUT_BEAT_W-1:0] beat;
    logic [LEN_W-1:0]      len;
    logic                  bf16;
    logic                  free;
  } wcmd_t;

  typedef struct packed {
    logic [JOB_W-1:0]    job;
    logic [SAMPLE_W-1:0] sample;
    logic [FEAT_W-1:0]   feature;
    logic                row_end;
  } binfo_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [SEQ_W-1:0] seq;
  } jendq_t;

  typedef struct packed {
    logic last;
    logic free;
    logic slot;
  } tag_t;

  // Job queue

  logic job_head_valid;
  logic job_pop;

  // The writer needs only the output fields of a job, and the bound checker
  // reads the queue levels
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_head;
  logic [JOB_FIFO_LEVEL_W-1:0] job_level;
  /* verilator lint_on UNUSEDSIGNAL */

  fsh_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(MAX_JOBS)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_ow_job_valid),
      .push_ready(ow_cmd_job_ready),
      .push_data (cmd_ow_job),
      .pop_valid (job_head_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head),
      .level     (job_level)
  );

  // Row and burst sequencing

  row_state_e row_state_q;
  row_state_e row_state_d;
  logic sample_ready_q;
  logic sample_fire;
  logic burst_ok;
  logic burst_fire;
  logic burst_last;
  logic end_push;
  logic end_push_ready;
  logic grad_end_fire;
  logic grad_burst_valid;
  logic [ADDR_W-1:0] grad_burst_addr;
  logic [LEN_W-1:0] grad_burst_len;
  logic grad_burst_row_last;
  logic [SAMPLE_W-1:0] grad_burst_sample;
  logic [FEAT_W-1:0] grad_burst_feature;
  logic grad_w_valid;
  logic grad_w_last;
  logic [AXI_DATA_W-1:0] grad_w_data;

  logic [JOB_W-1:0] job_id_q;
  logic job_rejected_q;
  logic job_backward_q;
  err_e job_err_q;
  logic job_bf16_q;
  logic [ADDR_W-1:0] job_out_addr_q;
  logic [ELEMS_W-1:0] job_elems_q;
  logic [OUT_BEAT_W-1:0] row_beats_q;
  logic [ADDR_W-1:0] row_addr_q;

  logic cur_slot_q;
  logic [SAMPLE_W-1:0] cur_sample_q;
  logic cur_last_q;
  logic [ADDR_W-1:0] burst_addr_q;
  logic [OUT_BEAT_W-1:0] burst_beat_q;
  logic [OUT_BEAT_W-1:0] burst_left_q;
  logic [SPAN_W-1:0] burst_span;
  logic [PAGE_W-1:0] page_left;
  logic [SEQ_W-1:0] gen_count_q;

  logic [ELEMS_W-1:0] head_elems;
  logic [ELEMS_W-1:0] head_dense;
  logic [OUT_BEAT_W-1:0] setup_beats;

  assign sample_fire = sample_ready_q && flat_ow_sample_valid;
  assign burst_fire = row_state_q == ROW_BURST && burst_ok;
  assign burst_last = OUT_BEAT_W'(burst_span) == burst_left_q;
  assign end_push = row_state_q == ROW_END && end_push_ready;
  assign job_pop = row_state_q == ROW_SETUP;

  // Row length E = F(F-1)/2, plus D with dense first
  assign head_dense = job_head.dense_first ?
      (ELEMS_W'(job_head.dim) + ELEMS_W'(1)) * ELEMS_W'(DIM_STEP) : '0;
  assign head_elems = ELEMS_W'((ELEMS_W'(job_head.last_feature) * (ELEMS_W'(job_head.last_feature) +
                                                                    ELEMS_W'(1))) >> 1) +
      head_dense;

  // Beats per row, 16 FP32 or 32 BF16 elements a beat
  assign setup_beats = job_bf16_q ? OUT_BEAT_W'((job_elems_q + ELEMS_W'(31)) >> 5) :
      OUT_BEAT_W'((job_elems_q + ELEMS_W'(15)) >> 4);

  // Burst length: at most 16 beats, the rest of the row, the rest of the page
  always_comb begin
    page_left  = PAGE_W'(PAGE_BEATS) - PAGE_W'(burst_addr_q[11:BEAT_OFFSET_W]);
    burst_span = SPAN_W'(WR_BURST_MAX);
    if (burst_left_q < OUT_BEAT_W'(burst_span)) begin
      burst_span = SPAN_W'(burst_left_q);
    end
    if (page_left < PAGE_W'(burst_span)) begin
      burst_span = SPAN_W'(page_left);
    end
  end

  always_comb begin
    row_state_d = row_state_q;
    case (row_state_q)
      ROW_IDLE: begin
        if (job_head_valid) row_state_d = ROW_SETUP;
      end
      ROW_SETUP: begin
        if (job_rejected_q) begin
          row_state_d = ROW_END;
        end else begin
          row_state_d = job_backward_q ? ROW_GRAD : ROW_WAIT;
        end
      end
      ROW_WAIT: begin
        if (sample_fire) row_state_d = ROW_BURST;
      end
      ROW_BURST: begin
        if (burst_fire && burst_last) row_state_d = cur_last_q ? ROW_END : ROW_WAIT;
      end
      ROW_GRAD: begin
        if (grad_end_fire) row_state_d = ROW_END;
      end
      ROW_END: begin
        if (end_push_ready) row_state_d = ROW_IDLE;
      end
      default: row_state_d = ROW_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_state_q <= ROW_IDLE;
      sample_ready_q <= 1'b0;
      gen_count_q <= '0;
    end else begin
      row_state_q <= row_state_d;
      sample_ready_q <= row_state_d == ROW_WAIT;
      if (burst_fire || grad_burst_valid) begin
        gen_count_q <= gen_count_q + SEQ_W'(1);
      end
    end
  end

  assign ow_flat_sample_ready = sample_ready_q;

  // Job fields from the head of the queue
  always_ff @(posedge clk) begin
    if (row_state_q == ROW_IDLE && job_head_valid) begin
      job_id_q <= job_head.job;
      job_rejected_q <= job_head.rejected;
      job_backward_q <= job_head.backward;
      job_err_q <= job_head.err;
      job_bf16_q <= job_head.out_bf16;
      job_out_addr_q <= job_head.out_addr;
      job_elems_q <= head_elems;
    end
    if (row_state_q == ROW_SETUP) begin
      row_beats_q <= setup_beats;
    end
  end

  // Address of the next row, then of the next burst
  always_ff @(posedge clk) begin
    if (row_state_q == ROW_SETUP) begin
      row_addr_q <= job_out_addr_q;
    end else if (sample_fire) begin
      row_addr_q <= row_addr_q + ADDR_W'({row_beats_q, BEAT_OFFSET_W'(0)});
    end
    if (sample_fire) begin
      cur_slot_q   <= flat_ow_sample.slot;
      cur_sample_q <= flat_ow_sample.sample.meta.sample;
      cur_last_q   <= flat_ow_sample.sample.meta.last_sample;
      burst_addr_q <= row_addr_q;
      burst_beat_q <= '0;
      burst_left_q <= row_beats_q;
    end else if (burst_fire) begin
      burst_addr_q <= burst_addr_q + ADDR_W'({burst_span, BEAT_OFFSET_W'(0)});
      burst_beat_q <= burst_beat_q + OUT_BEAT_W'(burst_span);
      burst_left_q <= burst_left_q - OUT_BEAT_W'(burst_span);
    end
  end

  // Burst queues

  aw_t aw_push;
  aw_t aw_head;
  wcmd_t wcmd_push;
  wcmd_t wcmd_head;
  binfo_t info_push;
  binfo_t info_head;
  logic aw_push_ready;
  logic wcmd_push_ready;
  logic info_push_ready;
  logic wcmd_valid;
  logic wcmd_pop;
  logic b_accept;

  /* verilator lint_off UNUSEDSIGNAL */
  logic info_valid;
  logic [$clog2(AW_DEPTH+1)-1:0] aw_level;
  logic [$clog2(CMD_DEPTH+1)-1:0] wcmd_level;
  logic [INFO_LEVEL_W-1:0] info_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // The response queue is WR_OUTSTANDING deep, which caps the bursts waiting for B
  assign burst_ok = aw_push_ready && wcmd_push_ready && info_push_ready;

  assign aw_push.addr = grad_burst_valid ? grad_burst_addr : burst_addr_q;
  assign aw_push.len = grad_burst_valid ? grad_burst_len : LEN_W'(burst_span - SPAN_W'(1));
  assign wcmd_push.slot = cur_slot_q;
  assign wcmd_push.beat = burst_beat_q;
  assign wcmd_push.len = LEN_W'(burst_span - SPAN_W'(1));
  assign wcmd_push.bf16 = job_bf16_q;
  assign wcmd_push.free = burst_last;
  assign info_push.job = job_id_q;
  assign info_push.sample = grad_burst_valid ? grad_burst_sample : cur_sample_q;
  assign info_push.feature = grad_burst_valid ? grad_burst_feature : '0;
  assign info_push.row_end = grad_burst_valid && grad_burst_row_last;

  fsh_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_fire || grad_burst_valid),
      .push_ready(aw_push_ready),
      .push_data (aw_push),
      .pop_valid (m_axi_wr_awvalid),
      .pop_ready (m_axi_wr_awready),
      .pop_data  (aw_head),
      .level     (aw_level)
  );

  assign m_axi_wr_awaddr  = aw_head.addr;
  assign m_axi_wr_awid    = '0;
  assign m_axi_wr_awlen   = AXI_LEN_W'(aw_head.len);
  assign m_axi_wr_awsize  = AXI_SIZE_64B;
  assign m_axi_wr_awburst = AXI_BURST_INCR;

  fsh_fifo #(
      .WIDTH($bits(wcmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_wcmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_fire),
      .push_ready(wcmd_push_ready),
      .push_data (wcmd_push),
      .pop_valid (wcmd_valid),
      .pop_ready (wcmd_pop),
      .pop_data  (wcmd_head),
      .level     (wcmd_level)
  );

  fsh_fifo #(
      .WIDTH($bits(binfo_t)),
      .DEPTH(WR_OUTSTANDING)
  ) u_info_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_fire || grad_burst_valid),
      .push_ready(info_push_ready),
      .push_data (info_push),
      .pop_valid (info_valid),
      .pop_ready (b_accept),
      .pop_data  (info_head),
      .level     (info_level)
  );

  // Beat reads, each with a reserved place in the W buffer

  logic [LEN_W-1:0] rd_count_q;
  logic rd_issue;
  logic rd_last;
  logic rd_valid_q;
  logic rd_slot_q;
  logic rd_bf16_q;
  logic [OUT_BEAT_W-1:0] rd_beat_q;
  logic [W_LEVEL_W-1:0] w_reserved_q;
  logic w_fire;
  tag_t tag_q[FLAT_RD_LAT+1];
  tag_t tag_issue;

  // The flatten unit reads two lines for a BF16 beat, so a BF16 read is
  // never followed by a read in the next cycle.
  assign rd_issue = wcmd_valid && w_reserved_q < W_LEVEL_W'(W_DEPTH) && !(rd_valid_q && rd_bf16_q);
  assign rd_last = rd_count_q == wcmd_head.len;
  assign wcmd_pop = rd_issue && rd_last;
  assign w_fire = m_axi_wr_wvalid && m_axi_wr_wready;

  assign tag_issue.last = rd_last;
  assign tag_issue.free = rd_last && wcmd_head.free;
  assign tag_issue.slot = wcmd_head.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q   <= '0;
      rd_valid_q   <= 1'b0;
      w_reserved_q <= '0;
      for (int stage = 0; stage <= FLAT_RD_LAT; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      if (rd_issue) begin
        rd_count_q <= rd_last ? '0 : rd_count_q + LEN_W'(1);
      end
      rd_valid_q <= rd_issue;
      w_reserved_q <= w_reserved_q + W_LEVEL_W'(rd_issue) + W_LEVEL_W'(grad_w_valid) -
          W_LEVEL_W'(w_fire);
      tag_q[0] <= tag_issue;
      for (int stage = 1; stage <= FLAT_RD_LAT; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      rd_slot_q <= wcmd_head.slot;
      rd_bf16_q <= wcmd_head.bf16;
      rd_beat_q <= wcmd_head.beat + OUT_BEAT_W'(rd_count_q);
    end
  end

  assign ow_flat_rd_valid = rd_valid_q;
  assign ow_flat_rd_slot  = rd_slot_q;
  assign ow_flat_rd_beat  = rd_beat_q;

  // Free the slot once its last beat has come back
  logic free_valid_q;
  logic free_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= flat_ow_rd_valid && tag_q[FLAT_RD_LAT].free;
    end
  end

  always_ff @(posedge clk) begin
    if (flat_ow_rd_valid && tag_q[FLAT_RD_LAT].free) begin
      free_slot_q <= tag_q[FLAT_RD_LAT].slot;
    end
  end

  assign ow_flat_free_valid = free_valid_q;
  assign ow_flat_free_slot  = free_slot_q;

  // Backward job rows

  logic [W_LEVEL_W-1:0] w_level;
  logic flat_idle;
  logic grad_active;
  logic grad_row_idle;

  // Rows go straight into the W buffer, so no flatten read may be in flight
  assign flat_idle = !wcmd_valid && (w_reserved_q == w_level);
  assign grad_active = (row_state_q == ROW_GRAD) && flat_idle;

  fsh_ow_grad u_grad (
      .clk               (clk),
      .rst_n             (rst_n),
      .grad_ow_beat_valid(grad_ow_beat_valid),
      .ow_grad_beat_ready(ow_grad_beat_ready),
      .grad_ow_beat      (grad_ow_beat),
      .active            (grad_active),
      .w_room            (w_reserved_q < W_LEVEL_W'(W_DEPTH)),
      .burst_room        (aw_push_ready && info_push_ready),
      .burst_valid       (grad_burst_valid),
      .burst_addr        (grad_burst_addr),
      .burst_len         (grad_burst_len),
      .burst_row_last    (grad_burst_row_last),
      .burst_sample      (grad_burst_sample),
      .burst_feature     (grad_burst_feature),
      .w_valid           (grad_w_valid),
      .w_last            (grad_w_last),
      .w_data            (grad_w_data),
      .row_idle          (grad_row_idle)
  );

  // Take the job status once no row is partly taken
  assign ow_grad_end_ready = (row_state_q == ROW_GRAD) && grad_row_idle;
  assign grad_end_fire = grad_ow_end_valid && ow_grad_end_ready;

  // W buffer

  /* verilator lint_off UNUSEDSIGNAL */
  logic w_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  fsh_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(flat_ow_rd_valid || grad_w_valid),
      .push_ready(w_push_ready),
      .push_data (grad_w_valid ? {grad_w_last, grad_w_data} :
                                 {tag_q[FLAT_RD_LAT].last, flat_ow_rd_data}),
      .pop_valid (m_axi_wr_wvalid),
      .pop_ready (m_axi_wr_wready),
      .pop_data  ({m_axi_wr_wlast, m_axi_wr_wdata}),
      .level     (w_level)
  );

  assign m_axi_wr_wstrb = '1;

  // Write responses

  logic [INFO_LEVEL_W-1:0] aw_wait_q;
  logic [SEQ_W-1:0] b_count_q;
  logic stray_q;
  logic aw_fire;
  logic b_fire;
  logic b_error;

  // BREADY follows the synchronized reset, so a response is taken from the
  // cycle in which the reset is released, as the interface specifies.
  assign m_axi_wr_bready = rst_n;

  assign aw_fire = m_axi_wr_awvalid && m_axi_wr_awready;
  assign b_fire = m_axi_wr_bvalid && m_axi_wr_bready;
  assign b_accept = b_fire && m_axi_wr_bid == '0 && aw_wait_q != '0;
  assign b_error = m_axi_wr_bresp != AXI_RESP_OKAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait_q <= '0;
      b_count_q <= '0;
      stray_q   <= 1'b0;
    end else begin
      aw_wait_q <= aw_wait_q + INFO_LEVEL_W'(aw_fire) - INFO_LEVEL_W'(b_accept);
      if (b_accept) begin
        b_count_q <= b_count_q + SEQ_W'(1);
      end
      stray_q <= b_fire && !b_accept;
    end
  end

  assign ow_cmd_stray = stray_q;

  // Report a row once the response of its last burst is in
  logic row_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_done_q <= 1'b0;
    end else begin
      row_done_q <= b_accept && info_head.row_end;
    end
  end

  assign ow_grad_row_done = row_done_q;

  // Status per job slot

  logic [ERR_KINDS-1:0] job_errs_q[MAX_JOBS];
  err_e job_first_err_q[MAX_JOBS];
  logic [SAMPLE_W-1:0] job_first_sample_q[MAX_JOBS];
  logic [FEAT_W-1:0] job_first_feature_q[MAX_JOBS];
  logic [31:0] job_poisoned_q[MAX_JOBS];
  logic [MAX_JOBS-1:0] job_wr_err_q;
  logic [SAMPLE_W-1:0] job_wr_sample_q[MAX_JOBS];
  logic [FEAT_W-1:0] job_wr_feature_q[MAX_JOBS];
  logic [MAX_JOBS-1:0] job_written_q;
  logic [STAMP_W-1:0] job_stamp_q[MAX_JOBS];
  sstat_t sample_stat;

  assign sample_stat = flat_ow_sample.sample.stat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wr_err_q  <= '0;
      job_written_q <= '0;
    end else begin
      for (int job = 0; job < MAX_JOBS; job++) begin
        if (row_state_q == ROW_SETUP && job_id_q == JOB_W'(job)) begin
          job_wr_err_q[job]  <= 1'b0;
          job_written_q[job] <= 1'b0;
        end else if (b_accept && info_head.job == JOB_W'(job)) begin
          job_written_q[job] <= 1'b1;
          if (b_error) begin
            job_wr_err_q[job] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int job = 0; job < MAX_JOBS; job++) begin
      if (row_state_q == ROW_SETUP && job_id_q == JOB_W'(job)) begin
        job_errs_q[job] <= job_rejected_q ? err_bit(job_err_q) : '0;
        job_first_err_q[job] <= job_rejected_q ? job_err_q : ERR_NONE;
        job_first_sample_q[job] <= '0;
        job_first_feature_q[job] <= '0;
        job_poisoned_q[job] <= '0;
      end else if (sample_fire && job_id_q == JOB_W'(job)) begin
        job_errs_q[job] <= job_errs_q[job] | sample_stat.errs;
        if (job_errs_q[job] == '0 && sample_stat.errs != '0) begin
          job_first_err_q[job] <= sample_stat.first_err;
          job_first_sample_q[job] <= flat_ow_sample.sample.meta.sample;
          job_first_feature_q[job] <= sample_stat.first_feature;
        end
        job_poisoned_q[job] <= job_poisoned_q[job] + 32'(sample_stat.poisoned);
      end else if (grad_end_fire && job_id_q == JOB_W'(job)) begin
        job_errs_q[job] <= grad_ow_end.errs;
        job_first_err_q[job] <= grad_ow_end.first_err;
        job_first_sample_q[job] <= grad_ow_end.first_sample;
        job_first_feature_q[job] <= grad_ow_end.first_feature;
        job_poisoned_q[job] <= grad_ow_end.poisoned;
      end
      if (b_accept && info_head.job == JOB_W'(job)) begin
        job_stamp_q[job] <= cmd_ow_cycle;
        if (b_error && !job_wr_err_q[job]) begin
          job_wr_sample_q[job]  <= info_head.sample;
          job_wr_feature_q[job] <= info_head.feature;
        end
      end
    end
  end

  // Job ends, in order behind the bursts generated before them

  jendq_t end_push_data;
  jendq_t end_head;
  logic end_head_valid;
  logic end_leave;
  logic [SEQ_W-1:0] end_distance;
  logic end_valid_q;
  jend_t end_q;
  jend_t end_next;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_FIFO_LEVEL_W-1:0] end_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign end_push_data.job = job_id_q;
  assign end_push_data.seq = gen_count_q;

  fsh_fifo #(
      .WIDTH($bits(jendq_t)),
      .DEPTH(MAX_JOBS)
  ) u_end_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(end_push),
      .push_ready(end_push_ready),
      .push_data (end_push_data),
      .pop_valid (end_head_valid),
      .pop_ready (end_leave),
      .pop_data  (end_head),
      .level     (end_level)
  );

  // Every burst ahead of the end has its response once the response count
  // has reached the end's count. Later bursts may already have answered
  // while earlier ends left, so compare the sign of the difference. At most
  // WR_OUTSTANDING bursts wait, half the range of the counts.
  assign end_distance = b_count_q - end_head.seq;
  assign end_leave = end_head_valid && !end_distance[SEQ_W-1];

  always_comb begin
    logic [JOB_W-1:0] job;
    job = end_head.job;
    end_next.job = job;
    end_next.errs = job_errs_q[job] | (job_wr_err_q[job] ? err_bit(ERR_WR) : '0);
    end_next.first_err = job_first_err_q[job];
    end_next.first_sample = job_first_sample_q[job];
    end_next.first_feature = job_first_feature_q[job];
    if (job_errs_q[job] == '0) begin
      end_next.first_err = job_wr_err_q[job] ? ERR_WR : ERR_NONE;
      end_next.first_sample = job_wr_err_q[job] ? job_wr_sample_q[job] : '0;
      end_next.first_feature = job_wr_err_q[job] ? job_wr_feature_q[job] : '0;
    end
    end_next.poisoned  = job_poisoned_q[job];
    end_next.end_stamp = job_written_q[job] ? job_stamp_q[job] : cmd_ow_cycle;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= end_leave;
    end
  end

  always_ff @(posedge clk) begin
    if (end_leave) begin
      end_q <= end_next;
    end
  end

  assign ow_cmd_end_valid = end_valid_q;
  assign ow_cmd_end = end_q;

endmodule
