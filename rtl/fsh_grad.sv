// Gradient unit

module fsh_grad
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int D_MAX        = DEFAULT_D_MAX,
    parameter int GRAD_WORDS   = DEFAULT_GRAD_WORDS,
    parameter int GRAD_SETS    = DEFAULT_GRAD_SETS,
    parameter int GRAD_WAYS    = DEFAULT_GRAD_WAYS
) (
    input logic clk,
    input logic rst_n,

    // Backward jobs
    input  logic cmd_grad_job_valid,
    output logic grad_cmd_job_ready,
    input  job_t cmd_grad_job,

    // Bag tokens and row requests
    input  logic    idx_grad_bag_valid,
    output logic    grad_idx_bag_ready,
    input  bag_t    idx_grad_bag,
    input  logic    idx_grad_row_valid,
    output logic    grad_idx_row_ready,
    input  rowreq_t idx_grad_row,

    // Direct reads
    output logic grad_issue_rd_valid,
    input  logic issue_grad_rd_ready,
    output drd_t grad_issue_rd,

    // Direct read beats
    input logic   [NUM_RD_PORTS-1:0] rob_grad_beat_valid,
    input dbeat_t                    rob_grad_beat      [NUM_RD_PORTS],

    // Row writes and job status
    output logic    grad_ow_beat_valid,
    input  logic    ow_grad_beat_ready,
    output gwbeat_t grad_ow_beat,
    output logic    grad_ow_end_valid,
    input  logic    ow_grad_end_ready,
    output gend_t   grad_ow_end,
    input  logic    ow_grad_row_done,

    // Cache write-update
    output logic    grad_hot_upd_valid,
    output gwbeat_t grad_hot_upd,

    // Registers
    output logic         [GRAD_COUNTERS-1:0][GRAD_COUNTER_W-1:0] grad_cmd_count,
    input  logic         [GRAD_COUNTERS-1:0]                     cmd_grad_count_clear,
    input  logic                                                 cmd_grad_inject_arm,
    input  grad_inject_t                                         cmd_grad_inject,
    output logic                                                 grad_cmd_inject_done
);

  localparam int CODEWORD_CNT_W = 6;

  // Job register

  logic busy_q;
  logic job_start_q;
  job_t job_q;
  logic job_take;
  logic job_done;

  assign grad_cmd_job_ready = !busy_q;
  assign job_take = cmd_grad_job_valid && !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      job_start_q <= 1'b0;
    end else begin
      if (job_take) begin
        busy_q <= 1'b1;
      end else if (job_done) begin
        busy_q <= 1'b0;
      end
      job_start_q <= job_take;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      job_q <= cmd_grad_job;
    end
  end

  // Route direct beats by their landing tag

  logic [NUM_RD_PORTS-1:0] dy_beat_valid;
  logic [NUM_RD_PORTS-1:0] row_beat_valid;

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_route
    assign dy_beat_valid[p]  = rob_grad_beat_valid[p] && !rob_grad_beat[p].tag[GRAD_TAG_ROW];
    assign row_beat_valid[p] = rob_grad_beat_valid[p] && rob_grad_beat[p].tag[GRAD_TAG_ROW];
  end : g_route

  // Collect side

  logic dy_rd_valid;
  logic dy_rd_ready;
  drd_t dy_rd;
  logic close_valid;
  logic close_half;
  logic [GRAD_WORD_W:0] close_entries;
  logic close_last;
  logic [1:0] half_free;
  logic list_rd_en;
  logic list_rd_half;
  logic [GRAD_WORD_W-1:0] list_rd_index;
  grad_entry_t list_rd_entry;
  logic list_rd_poison;
  logic acc_rd_en;
  logic acc_rd_half;
  logic [GRAD_WORD_W-1:0] acc_rd_word;
  logic [GRAD_WORD_BITS-1:0] acc_rd_data;
  logic acc_rd_ue;
  gend_t bag_status;
  logic cnt_contrib;
  logic cnt_merged;
  logic cnt_stall;
  logic [CODEWORD_CNT_W-1:0] cnt_corrected;
  logic [CODEWORD_CNT_W-1:0] cnt_uncorrected;

  fsh_grad_collect #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .D_MAX       (D_MAX),
      .GRAD_WORDS  (GRAD_WORDS),
      .GRAD_SETS   (GRAD_SETS),
      .GRAD_WAYS   (GRAD_WAYS)
  ) u_collect (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start_q),
      .job_q             (job_q),
      .idx_grad_bag_valid(idx_grad_bag_valid),
      .grad_idx_bag_ready(grad_idx_bag_ready),
      .idx_grad_bag      (idx_grad_bag),
      .idx_grad_row_valid(idx_grad_row_valid),
      .grad_idx_row_ready(grad_idx_row_ready),
      .idx_grad_row      (idx_grad_row),
      .dy_rd_valid       (dy_rd_valid),
      .dy_rd_ready       (dy_rd_ready),
      .dy_rd             (dy_rd),
      .dy_beat_valid     (dy_beat_valid),
      .dy_beat           (rob_grad_beat),
      .close_valid       (close_valid),
      .close_half        (close_half),
      .close_entries     (close_entries),
      .close_last        (close_last),
      .half_free         (half_free),
      .list_rd_en        (list_rd_en),
      .list_rd_half      (list_rd_half),
      .list_rd_index     (list_rd_index),
      .list_rd_entry     (list_rd_entry),
      .list_rd_poison    (list_rd_poison),
      .acc_rd_en         (acc_rd_en),
      .acc_rd_half       (acc_rd_half),
      .acc_rd_word       (acc_rd_word),
      .acc_rd_data       (acc_rd_data),
      .acc_rd_ue         (acc_rd_ue),
      .bag_status        (bag_status),
      .cnt_contrib       (cnt_contrib),
      .cnt_merged        (cnt_merged),
      .cnt_stall         (cnt_stall),
      .cnt_corrected     (cnt_corrected),
      .cnt_uncorrected   (cnt_uncorrected),
      .inject_arm        (cmd_grad_inject_arm),
      .inject            (cmd_grad_inject),
      .inject_done       (grad_cmd_inject_done)
  );

  // Flush side

  logic row_rd_valid;
  logic row_rd_ready;
  drd_t row_rd;
  logic cnt_rows;
  logic cnt_groups;
  logic cnt_hold;

  fsh_grad_flush #(
      .NUM_RD_PORTS(NUM_RD_PORTS)
  ) u_flush (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start_q),
      .job_q             (job_q),
      .close_valid       (close_valid),
      .close_half        (close_half),
      .close_entries     (close_entries),
      .close_last        (close_last),
      .half_free         (half_free),
      .list_rd_en        (list_rd_en),
      .list_rd_half      (list_rd_half),
      .list_rd_index     (list_rd_index),
      .list_rd_entry     (list_rd_entry),
      .list_rd_poison    (list_rd_poison),
      .acc_rd_en         (acc_rd_en),
      .acc_rd_half       (acc_rd_half),
      .acc_rd_word       (acc_rd_word),
      .acc_rd_data       (acc_rd_data),
      .acc_rd_ue         (acc_rd_ue),
      .bag_status        (bag_status),
      .row_rd_valid      (row_rd_valid),
      .row_rd_ready      (row_rd_ready),
      .row_rd            (row_rd),
      .row_beat_valid    (row_beat_valid),
      .row_beat          (rob_grad_beat),
      .grad_ow_beat_valid(grad_ow_beat_valid),
      .ow_grad_beat_ready(ow_grad_beat_ready),
      .grad_ow_beat      (grad_ow_beat),
      .grad_ow_end_valid (grad_ow_end_valid),
      .ow_grad_end_ready (ow_grad_end_ready),
      .grad_ow_end       (grad_ow_end),
      .ow_grad_row_done  (ow_grad_row_done),
      .cnt_rows          (cnt_rows),
      .cnt_groups        (cnt_groups),
      .cnt_hold          (cnt_hold),
      .job_done          (job_done)
  );

  // Direct reads, row reads first. A dY read that waits at the skid keeps
  // its turn, because the skid takes only a steady offer.

  logic rd_in_ready;
  logic rd_in_valid;
  drd_t rd_in;
  logic rd_dy_held_q;
  logic rd_pick_dy;

  assign rd_pick_dy = rd_dy_held_q || !row_rd_valid;
  assign rd_in_valid = rd_pick_dy ? dy_rd_valid : row_rd_valid;
  assign rd_in = rd_pick_dy ? dy_rd : row_rd;
  assign row_rd_ready = rd_in_ready && !rd_pick_dy;
  assign dy_rd_ready = rd_in_ready && rd_pick_dy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_dy_held_q <= 1'b0;
    end else begin
      rd_dy_held_q <= rd_pick_dy && dy_rd_valid && !rd_in_ready;
    end
  end

  fsh_skid #(
      .WIDTH($bits(drd_t))
  ) u_rd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_in_valid),
      .in_ready (rd_in_ready),
      .in_data  (rd_in),
      .out_valid(grad_issue_rd_valid),
      .out_ready(issue_grad_rd_ready),
      .out_data (grad_issue_rd)
  );

  // Copy every accepted row beat to the cache
  assign grad_hot_upd_valid = grad_ow_beat_valid && ow_grad_beat_ready;
  assign grad_hot_upd = grad_ow_beat;

  // Counters, saturating, a clearing write wins

  function automatic logic [GRAD_COUNTER_W-1:0] saturate_add(logic [GRAD_COUNTER_W-1:0] count,
                                                             logic [CODEWORD_CNT_W-1:0] inc);
    logic [GRAD_COUNTER_W:0] total;
    total = {1'b0, count} + (GRAD_COUNTER_W + 1)'(inc);
    return total[GRAD_COUNTER_W] ? '1 : total[GRAD_COUNTER_W-1:0];
  endfunction

  logic [GRAD_COUNTERS-1:0][CODEWORD_CNT_W-1:0] count_inc;
  logic [GRAD_COUNTERS-1:0][GRAD_COUNTER_W-1:0] count_q;

  always_comb begin
    count_inc = '0;
    count_inc[GRAD_CNT_CONTRIB] = CODEWORD_CNT_W'(cnt_contrib);
    count_inc[GRAD_CNT_MERGED] = CODEWORD_CNT_W'(cnt_merged);
    count_inc[GRAD_CNT_ROWS] = CODEWORD_CNT_W'(cnt_rows);
    count_inc[GRAD_CNT_GROUPS] = CODEWORD_CNT_W'(cnt_groups);
    count_inc[GRAD_CNT_CORRECTED] = cnt_corrected;
    count_inc[GRAD_CNT_UNCORRECTED] = cnt_uncorrected;
    count_inc[GRAD_CNT_STALLS] = CODEWORD_CNT_W'(cnt_stall);
    count_inc[GRAD_CNT_HOLDS] = CODEWORD_CNT_W'(cnt_hold);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < GRAD_COUNTERS; c++) begin
        if (cmd_grad_count_clear[c]) begin
          count_q[c] <= '0;
        end else if (count_inc[c] != '0) begin
          count_q[c] <= saturate_add(count_q[c], count_inc[c]);
        end
      end
    end
  end

  assign grad_cmd_count = count_q;

endmodule
