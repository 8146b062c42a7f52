// Command processor

module fsh_cmd
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT,
    parameter int ARRAY_N      = DEFAULT_ARRAY_N,
    parameter int D_MAX        = DEFAULT_D_MAX,
    parameter int F_MAX        = DEFAULT_F_MAX,
    parameter int HOT_SETS     = DEFAULT_HOT_SETS,
    parameter int HOT_WAYS     = DEFAULT_HOT_WAYS,
    parameter int HOT_BEATS    = DEFAULT_HOT_BEATS,
    parameter int GRAD_WORDS   = DEFAULT_GRAD_WORDS,
    parameter int GRAD_SETS    = DEFAULT_GRAD_SETS,
    parameter int GRAD_WAYS    = DEFAULT_GRAD_WAYS
) (
    input  logic clk,
    input  logic rst_n,
    output logic irq,

    // Register slave
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    output logic [              1:0] s_axil_bresp,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,

    // Control reads
    output logic   cmd_issue_creq_valid,
    input  logic   issue_cmd_creq_ready,
    output creq_t  cmd_issue_creq,
    input  logic   rob_ctl_resp_valid,
    input  cresp_t rob_ctl_resp,

    // Accepted control read addresses
    input logic                  issue_cmd_ar_valid,
    input logic [CTRL_TAG_W-1:0] issue_cmd_ar_tag,

    // Index fetch
    output logic                 cmd_idx_job_valid,
    input  logic                 idx_cmd_job_ready,
    output job_t                 cmd_idx_job,
    output logic                 cmd_idx_table_we,
    output logic                 cmd_idx_table_half,
    output logic   [TABLE_W-1:0] cmd_idx_table_index,
    output table_t               cmd_idx_table,
    input  logic   [        1:0] idx_cmd_half_free,

    // Output writer
    output logic                cmd_ow_job_valid,
    input  logic                ow_cmd_job_ready,
    output job_t                cmd_ow_job,
    input  logic                ow_cmd_end_valid,
    input  jend_t               ow_cmd_end,
    output logic  [STAMP_W-1:0] cmd_ow_cycle,

    // Scratchpad ECC
    output logic        cmd_spad_inject_arm,
    output logic        cmd_spad_inject_two,
    output logic [ 6:0] cmd_spad_inject_bit0,
    output logic [ 6:0] cmd_spad_inject_bit1,
    input  logic        spad_cmd_inject_done,
    input  logic [31:0] spad_cmd_ecc_corrected,
    input  logic [31:0] spad_cmd_ecc_uncorrected,
    output logic [ 1:0] cmd_spad_ecc_clear,

    // Pin and unpin jobs
    output logic    cmd_hot_job_valid,
    input  logic    hot_cmd_job_ready,
    output hotjob_t cmd_hot_job,
    input  logic    hot_cmd_end_valid,
    input  hotend_t hot_cmd_end,

    // Fill engine control reads
    input  logic  hot_cmd_creq_valid,
    output logic  cmd_hot_creq_ready,
    input  creq_t hot_cmd_creq,

    // Hot-row cache counters and injection
    input  logic        [HOT_COUNTERS-1:0][HOT_COUNTER_W-1:0] hot_cmd_count,
    output logic        [HOT_COUNTERS-1:0]                    cmd_hot_count_clear,
    output logic                                              cmd_hot_inject_arm,
    output hot_inject_t                                       cmd_hot_inject,
    input  logic                                              hot_cmd_inject_done,

    // Backward jobs
    output logic cmd_grad_job_valid,
    input  logic grad_cmd_job_ready,
    output job_t cmd_grad_job,

    // Gradient unit counters and injection
    input  logic         [GRAD_COUNTERS-1:0][GRAD_COUNTER_W-1:0] grad_cmd_count,
    output logic         [GRAD_COUNTERS-1:0]                     cmd_grad_count_clear,
    output logic                                                 cmd_grad_inject_arm,
    output grad_inject_t                                         cmd_grad_inject,
    input  logic                                                 grad_cmd_inject_done,

    // Stray responses
    input logic rob_cmd_stray,
    input logic ow_cmd_stray
);

  localparam int RING_IDX_W = 16;
  localparam int CQ_COUNT_W = $clog2(CQ_DEPTH + 1);
  localparam int JOB_CNT_W = $clog2(MAX_JOBS + 1);

  // Completion queue entry
  typedef struct packed {
    logic [JOB_TAG_W-1:0]    tag;
    logic [CQ_ERR_KINDS-1:0] errs;
    logic [CQ_ERR_W-1:0]     first_err;
    logic [SAMPLE_W-1:0]     first_sample;
    logic [FEAT_W-1:0]       first_feature;
    logic [31:0]             poisoned;
    logic [STAMP_W-1:0]      start_stamp;
    logic [STAMP_W-1:0]      end_stamp;
  } cq_entry_t;

  // Job end of either source, in completion entry widths
  typedef struct packed {
    logic [JOB_W-1:0]        job;
    logic [CQ_ERR_KINDS-1:0] errs;
    logic [CQ_ERR_W-1:0]     first_err;
    logic [SAMPLE_W-1:0]     first_sample;
    logic [FEAT_W-1:0]       first_feature;
    logic [31:0]             poisoned;
    logic [STAMP_W-1:0]      end_stamp;
  } cend_t;

  // Pin and unpin job sequence
  typedef enum logic [1:0] {
    BAR_IDLE,
    BAR_OFFER,
    BAR_RUN,
    BAR_END
  } bar_state_e;

  // Register file and fetch pipeline
  logic                                  regs_fetch_enable;
  logic       [ADDR_W-BEAT_OFFSET_W-1:0] regs_fetch_ring_line;
  logic       [          RING_IDX_W-1:0] regs_fetch_ring_size;
  logic       [          RING_IDX_W-1:0] regs_fetch_ring_tail;
  logic                                  regs_fetch_ring_clear;
  logic       [          RING_IDX_W-1:0] fetch_regs_ring_head;
  logic                                  regs_cq_pop;
  logic       [             STAMP_W-1:0] regs_cycle;
  logic       [             STAMP_W-1:0] cycle_prev_q;

  // Job accounting
  logic                                  cq_fetch_room;
  logic                                  fetch_cq_launch;
  logic                                  fetch_cq_start_valid;
  logic       [               JOB_W-1:0] fetch_cq_start_job;
  logic                                  fetch_cq_tag_valid;
  logic       [               JOB_W-1:0] fetch_cq_tag_job;
  logic       [           JOB_TAG_W-1:0] fetch_cq_tag;
  logic                                  fetch_cq_barrier_valid;
  logic                                  fetch_cq_barrier_rejected;
  logic       [               JOB_W-1:0] fetch_cq_barrier_job;
  hotjob_t                               fetch_cq_barrier;
  logic                                  cq_fetch_barrier_done;
  logic                                  cq_fetch_alone;
  logic                                  cq_fetch_last_end;
  logic       [           JOB_CNT_W-1:0] jobs_q;
  logic       [           JOB_TAG_W-1:0] slot_tag_q                [MAX_JOBS];
  logic       [             STAMP_W-1:0] slot_start_q              [MAX_JOBS];

  // Pin and unpin jobs, and the control read channel they borrow
  bar_state_e                            bar_state_q;
  logic                                  bar_start;
  logic                                  bar_hot_end;
  logic                                  bar_reject_end;
  logic                                  hot_run;
  logic                                  fetch_creq_valid;
  logic                                  fetch_creq_ready;
  creq_t                                 fetch_creq;

  // Job ends and completion queue
  logic                                  end_valid_q;
  cend_t                                 end_d;
  cend_t                                 end_q;
  cq_entry_t                             cq_push_entry;
  // Always set by the reservation, the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  cq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  cq_valid;
  cq_entry_t                             cq_head;
  logic       [          CQ_COUNT_W-1:0] cq_count;

  fsh_cmd_regs #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT),
      .ARRAY_N     (ARRAY_N),
      .D_MAX       (D_MAX),
      .F_MAX       (F_MAX),
      .HOT_SETS    (HOT_SETS),
      .HOT_WAYS    (HOT_WAYS),
      .HOT_BEATS   (HOT_BEATS),
      .GRAD_WORDS  (GRAD_WORDS),
      .GRAD_SETS   (GRAD_SETS),
      .GRAD_WAYS   (GRAD_WAYS)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .irq                     (irq),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (s_axil_awprot),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (s_axil_arprot),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .regs_fetch_enable       (regs_fetch_enable),
      .regs_fetch_ring_line    (regs_fetch_ring_line),
      .regs_fetch_ring_size    (regs_fetch_ring_size),
      .regs_fetch_ring_tail    (regs_fetch_ring_tail),
      .regs_fetch_ring_clear   (regs_fetch_ring_clear),
      .fetch_regs_ring_head    (fetch_regs_ring_head),
      .cq_regs_valid           (cq_valid),
      .cq_regs_count           (cq_count),
      .cq_regs_jobs            (jobs_q),
      .cq_regs_tag             (cq_head.tag),
      .cq_regs_errs            (cq_head.errs),
      .cq_regs_first_err       (cq_head.first_err),
      .cq_regs_first_sample    (cq_head.first_sample),
      .cq_regs_first_feature   (cq_head.first_feature),
      .cq_regs_poisoned        (cq_head.poisoned),
      .cq_regs_start           (cq_head.start_stamp),
      .cq_regs_end             (cq_head.end_stamp),
      .regs_cq_pop             (regs_cq_pop),
      .regs_cycle              (regs_cycle),
      .cmd_spad_inject_arm     (cmd_spad_inject_arm),
      .cmd_spad_inject_two     (cmd_spad_inject_two),
      .cmd_spad_inject_bit0    (cmd_spad_inject_bit0),
      .cmd_spad_inject_bit1    (cmd_spad_inject_bit1),
      .spad_cmd_inject_done    (spad_cmd_inject_done),
      .spad_cmd_ecc_corrected  (spad_cmd_ecc_corrected),
      .spad_cmd_ecc_uncorrected(spad_cmd_ecc_uncorrected),
      .cmd_spad_ecc_clear      (cmd_spad_ecc_clear),
      .hot_cmd_count           (hot_cmd_count),
      .cmd_hot_count_clear     (cmd_hot_count_clear),
      .cmd_hot_inject_arm      (cmd_hot_inject_arm),
      .cmd_hot_inject          (cmd_hot_inject),
      .hot_cmd_inject_done     (hot_cmd_inject_done),
      .grad_cmd_count          (grad_cmd_count),
      .cmd_grad_count_clear    (cmd_grad_count_clear),
      .cmd_grad_inject_arm     (cmd_grad_inject_arm),
      .cmd_grad_inject         (cmd_grad_inject),
      .grad_cmd_inject_done    (grad_cmd_inject_done),
      .rob_cmd_stray           (rob_cmd_stray),
      .ow_cmd_stray            (ow_cmd_stray)
  );

  fsh_cmd_fetch #(
      .D_MAX(D_MAX),
      .F_MAX(F_MAX)
  ) u_fetch (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_fetch_enable        (regs_fetch_enable),
      .regs_fetch_ring_line     (regs_fetch_ring_line),
      .regs_fetch_ring_size     (regs_fetch_ring_size),
      .regs_fetch_ring_tail     (regs_fetch_ring_tail),
      .regs_fetch_ring_clear    (regs_fetch_ring_clear),
      .fetch_regs_ring_head     (fetch_regs_ring_head),
      .cq_fetch_room            (cq_fetch_room),
      .fetch_cq_launch          (fetch_cq_launch),
      .fetch_cq_start_valid     (fetch_cq_start_valid),
      .fetch_cq_start_job       (fetch_cq_start_job),
      .fetch_cq_tag_valid       (fetch_cq_tag_valid),
      .fetch_cq_tag_job         (fetch_cq_tag_job),
      .fetch_cq_tag             (fetch_cq_tag),
      .fetch_cq_barrier_valid   (fetch_cq_barrier_valid),
      .fetch_cq_barrier_rejected(fetch_cq_barrier_rejected),
      .fetch_cq_barrier_job     (fetch_cq_barrier_job),
      .fetch_cq_barrier         (fetch_cq_barrier),
      .cq_fetch_barrier_done    (cq_fetch_barrier_done),
      .cq_fetch_alone           (cq_fetch_alone),
      .cq_fetch_last_end        (cq_fetch_last_end),
      .cmd_issue_creq_valid     (fetch_creq_valid),
      .issue_cmd_creq_ready     (fetch_creq_ready),
      .cmd_issue_creq           (fetch_creq),
      .rob_ctl_resp_valid       (rob_ctl_resp_valid & ~hot_run),
      .rob_ctl_resp             (rob_ctl_resp),
      .issue_cmd_ar_valid       (issue_cmd_ar_valid & ~hot_run),
      .issue_cmd_ar_tag         (issue_cmd_ar_tag),
      .cmd_idx_job_valid        (cmd_idx_job_valid),
      .idx_cmd_job_ready        (idx_cmd_job_ready),
      .cmd_idx_job              (cmd_idx_job),
      .cmd_idx_table_we         (cmd_idx_table_we),
      .cmd_idx_table_half       (cmd_idx_table_half),
      .cmd_idx_table_index      (cmd_idx_table_index),
      .cmd_idx_table            (cmd_idx_table),
      .idx_cmd_half_free        (idx_cmd_half_free),
      .cmd_ow_job_valid         (cmd_ow_job_valid),
      .ow_cmd_job_ready         (ow_cmd_job_ready),
      .cmd_ow_job               (cmd_ow_job),
      .cmd_grad_job_valid       (cmd_grad_job_valid),
      .grad_cmd_job_ready       (grad_cmd_job_ready),
      .cmd_grad_job             (cmd_grad_job)
  );

  // Start a job only if its completion entry is already reserved
  assign cq_fetch_room = (jobs_q < JOB_CNT_W'(MAX_JOBS)) &&
      ((CQ_COUNT_W + 1)'(cq_count) + (CQ_COUNT_W + 1)'(jobs_q) < (CQ_COUNT_W + 1)'(CQ_DEPTH));

  // Count jobs from launch until their entry is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q <= '0;
    end else if (fetch_cq_launch != end_valid_q) begin
      jobs_q <= fetch_cq_launch ? jobs_q + JOB_CNT_W'(1) : jobs_q - JOB_CNT_W'(1);
    end
  end

  // Keep tag and start stamp per job slot. The descriptor address handshake
  // is reported one cycle late, and the counter copy one cycle old makes up
  // for it without adding logic behind the counter.
  always_ff @(posedge clk) begin
    cycle_prev_q <= regs_cycle;
    if (fetch_cq_start_valid) begin
      slot_start_q[fetch_cq_start_job] <= cycle_prev_q;
    end
    if (fetch_cq_tag_valid) begin
      slot_tag_q[fetch_cq_tag_job] <= fetch_cq_tag;
    end
  end

  // Let a backward job load once it is the only job in flight, and lift its
  // fetch barrier when the last entry is written
  assign cq_fetch_alone = (jobs_q == JOB_CNT_W'(1));
  assign cq_fetch_last_end = end_valid_q & (jobs_q == JOB_CNT_W'(1));

  // Hand a pin or unpin job over once it is the only job in flight
  assign bar_start = (bar_state_q == BAR_IDLE) & fetch_cq_barrier_valid & (jobs_q == JOB_CNT_W'(1));
  assign bar_reject_end = bar_start & fetch_cq_barrier_rejected;
  assign bar_hot_end = (bar_state_q == BAR_RUN) & hot_cmd_end_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_state_q <= BAR_IDLE;
    end else begin
      case (bar_state_q)
        BAR_IDLE: begin
          if (bar_start) begin
            bar_state_q <= fetch_cq_barrier_rejected ? BAR_END : BAR_OFFER;
          end
        end
        BAR_OFFER: begin
          if (hot_cmd_job_ready) begin
            bar_state_q <= BAR_RUN;
          end
        end
        BAR_RUN: begin
          if (hot_cmd_end_valid) begin
            bar_state_q <= BAR_END;
          end
        end
        default: bar_state_q <= BAR_IDLE;
      endcase
    end
  end

  assign cmd_hot_job_valid = (bar_state_q == BAR_OFFER);
  assign cmd_hot_job = fetch_cq_barrier;
  assign cq_fetch_barrier_done = (bar_state_q == BAR_END);

  // Lend the control read channel to the fill engine while its job runs
  assign hot_run = (bar_state_q == BAR_RUN);
  assign cmd_issue_creq_valid = hot_run ? hot_cmd_creq_valid : fetch_creq_valid;
  assign cmd_issue_creq = hot_run ? hot_cmd_creq : fetch_creq;
  assign fetch_creq_ready = issue_cmd_creq_ready & ~hot_run;
  assign cmd_hot_creq_ready = issue_cmd_creq_ready & hot_run;

  // Select the job end, widening the gather error fields
  always_comb begin
    end_d.job           = ow_cmd_end.job;
    end_d.errs          = CQ_ERR_KINDS'(ow_cmd_end.errs);
    end_d.first_err     = CQ_ERR_W'(ow_cmd_end.first_err);
    end_d.first_sample  = ow_cmd_end.first_sample;
    end_d.first_feature = ow_cmd_end.first_feature;
    end_d.poisoned      = ow_cmd_end.poisoned;
    end_d.end_stamp     = ow_cmd_end.end_stamp;
    if (bar_hot_end) begin
      end_d.job           = fetch_cq_barrier_job;
      end_d.errs          = hot_cmd_end.errs;
      end_d.first_err     = hot_cmd_end.first_err;
      end_d.first_sample  = hot_cmd_end.first_entry;
      end_d.first_feature = '0;
      end_d.poisoned      = 32'(hot_cmd_end.failed);
      end_d.end_stamp     = regs_cycle;
    end else if (bar_reject_end) begin
      end_d.job           = fetch_cq_barrier_job;
      end_d.errs          = CQ_ERR_KINDS'(err_bit(ERR_DESC_INVALID));
      end_d.first_err     = CQ_ERR_W'(ERR_DESC_INVALID);
      end_d.first_sample  = '0;
      end_d.first_feature = '0;
      end_d.poisoned      = '0;
      end_d.end_stamp     = regs_cycle;
    end
  end

  // Register the job end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= ow_cmd_end_valid | bar_hot_end | bar_reject_end;
    end
  end

  always_ff @(posedge clk) begin
    if (ow_cmd_end_valid || bar_hot_end || bar_reject_end) begin
      end_q <= end_d;
    end
  end

  // Write the completion entry
  always_comb begin
    cq_push_entry.tag           = slot_tag_q[end_q.job];
    cq_push_entry.errs          = end_q.errs;
    cq_push_entry.first_err     = end_q.first_err;
    cq_push_entry.first_sample  = end_q.first_sample;
    cq_push_entry.first_feature = end_q.first_feature;
    cq_push_entry.poisoned      = end_q.poisoned;
    cq_push_entry.start_stamp   = slot_start_q[end_q.job];
    cq_push_entry.end_stamp     = end_q.end_stamp;
  end

  fsh_fifo #(
      .WIDTH($bits(cq_entry_t)),
      .DEPTH(CQ_DEPTH)
  ) u_cq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(end_valid_q),
      .push_ready(cq_push_ready),
      .push_data (cq_push_entry),
      .pop_valid (cq_valid),
      .pop_ready (regs_cq_pop),
      .pop_data  (cq_head),
      .level     (cq_count)
  );

  assign cmd_ow_cycle = regs_cycle;

endmodule
