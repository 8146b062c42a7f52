// Gradient collect side

module fsh_grad_collect
  import fsh_pkg::*;
  import fsh_grad_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int D_MAX = DEFAULT_D_MAX,
    parameter int GRAD_WORDS = DEFAULT_GRAD_WORDS,
    parameter int GRAD_SETS = DEFAULT_GRAD_SETS,
    parameter int GRAD_WAYS = DEFAULT_GRAD_WAYS
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic job_start,
    input job_t job_q,

    // Bag tokens and row requests
    input  logic    idx_grad_bag_valid,
    output logic    grad_idx_bag_ready,
    input  bag_t    idx_grad_bag,
    input  logic    idx_grad_row_valid,
    output logic    grad_idx_row_ready,
    input  rowreq_t idx_grad_row,

    // dY reads
    output logic                      dy_rd_valid,
    input  logic                      dy_rd_ready,
    output drd_t                      dy_rd,
    input  logic   [NUM_RD_PORTS-1:0] dy_beat_valid,
    input  dbeat_t                    dy_beat      [NUM_RD_PORTS],

    // Groups, to the flush
    output logic                 close_valid,
    output logic                 close_half,
    output logic [GRAD_WORD_W:0] close_entries,
    output logic                 close_last,
    input  logic [          1:0] half_free,

    // Entry list
    input  logic                          list_rd_en,
    input  logic                          list_rd_half,
    input  logic        [GRAD_WORD_W-1:0] list_rd_index,
    output grad_entry_t                   list_rd_entry,
    output logic                          list_rd_poison,

    // Accumulator read
    input  logic                      acc_rd_en,
    input  logic                      acc_rd_half,
    input  logic [   GRAD_WORD_W-1:0] acc_rd_word,
    output logic [GRAD_WORD_BITS-1:0] acc_rd_data,
    output logic                      acc_rd_ue,

    // Bag errors of the job, valid with close_last
    output gend_t bag_status,

    // Counter pulses and counts
    output logic                    cnt_contrib,
    output logic                    cnt_merged,
    output logic                    cnt_stall,
    output logic [GRAD_COUNT_W-1:0] cnt_corrected,
    output logic [GRAD_COUNT_W-1:0] cnt_uncorrected,

    // ECC injection
    input  logic         inject_arm,
    input  grad_inject_t inject,
    output logic         inject_done
);

  // Bag stage

  logic head_valid;
  grad_bag_t head;
  logic head_done;
  err_e head_done_err;
  logic bags_done;
  logic slot_release;
  logic dy_word_rd_en;
  logic [GRAD_SLOT_W-1:0] dy_word_rd_slot;
  logic [GRAD_INDEX_W-1:0] dy_word_rd_index;
  grad_dy_row_t dy_word_rd_data;

  fsh_grad_bag #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .D_MAX       (D_MAX)
  ) u_bag (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start),
      .job_q             (job_q),
      .idx_grad_bag_valid(idx_grad_bag_valid),
      .grad_idx_bag_ready(grad_idx_bag_ready),
      .idx_grad_bag      (idx_grad_bag),
      .dy_rd_valid       (dy_rd_valid),
      .dy_rd_ready       (dy_rd_ready),
      .dy_rd             (dy_rd),
      .dy_beat_valid     (dy_beat_valid),
      .dy_beat           (dy_beat),
      .head_valid        (head_valid),
      .head              (head),
      .head_done         (head_done),
      .head_done_err     (head_done_err),
      .slot_release      (slot_release),
      .dy_word_rd_en     (dy_word_rd_en),
      .dy_word_rd_slot   (dy_word_rd_slot),
      .dy_word_rd_index  (dy_word_rd_index),
      .dy_word_rd_data   (dy_word_rd_data),
      .bags_done         (bags_done),
      .bag_status        (bag_status)
  );

  // Lookup

  logic row_op_valid;
  logic row_op_ready;
  grad_row_op_t row_op;
  logic wr_done;
  logic wr_done_half;
  logic [1:0] poison_clear;

  fsh_grad_lookup #(
      .GRAD_WORDS(GRAD_WORDS),
      .GRAD_SETS (GRAD_SETS),
      .GRAD_WAYS (GRAD_WAYS)
  ) u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_start         (job_start),
      .job_q             (job_q),
      .idx_grad_row_valid(idx_grad_row_valid),
      .grad_idx_row_ready(grad_idx_row_ready),
      .idx_grad_row      (idx_grad_row),
      .head_valid        (head_valid),
      .head              (head),
      .head_done         (head_done),
      .head_done_err     (head_done_err),
      .bags_done         (bags_done),
      .row_op_valid      (row_op_valid),
      .row_op_ready      (row_op_ready),
      .row_op            (row_op),
      .wr_done           (wr_done),
      .wr_done_half      (wr_done_half),
      .poison_clear      (poison_clear),
      .close_valid       (close_valid),
      .close_half        (close_half),
      .close_entries     (close_entries),
      .close_last        (close_last),
      .half_free         (half_free),
      .list_rd_en        (list_rd_en),
      .list_rd_half      (list_rd_half),
      .list_rd_index     (list_rd_index),
      .list_rd_entry     (list_rd_entry),
      .cnt_contrib       (cnt_contrib),
      .cnt_merged        (cnt_merged)
  );

  // Word issue

  logic op_valid;
  grad_word_op_t op;
  logic [31:0] op_scalar;

  fsh_grad_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .dim             (job_q.dim),
      .row_valid       (row_op_valid),
      .row_ready       (row_op_ready),
      .row             (row_op),
      .dy_word_rd_en   (dy_word_rd_en),
      .dy_word_rd_slot (dy_word_rd_slot),
      .dy_word_rd_index(dy_word_rd_index),
      .slot_release    (slot_release),
      .op_valid        (op_valid),
      .op              (op),
      .op_scalar       (op_scalar),
      .cnt_stall       (cnt_stall)
  );

  // Coefficient

  logic [GRAD_WORD_BITS-1:0] coef;

  fsh_grad_coef u_coef (
      .clk        (clk),
      .dy_bf16    (job_q.dense_bf16),
      .op_valid   (op_valid),
      .op_odd_word(op.index[0]),
      .op_scalar  (op_scalar),
      .dy_row     (dy_word_rd_data),
      .coef       (coef)
  );

  // Accumulator

  fsh_grad_acc #(
      .GRAD_WORDS(GRAD_WORDS)
  ) u_acc (
      .clk            (clk),
      .rst_n          (rst_n),
      .dim            (job_q.dim),
      .op_valid       (op_valid),
      .op             (op),
      .coef           (coef),
      .wr_done        (wr_done),
      .wr_done_half   (wr_done_half),
      .poison_clear   (poison_clear),
      .list_rd_en     (list_rd_en),
      .list_rd_half   (list_rd_half),
      .list_rd_index  (list_rd_index),
      .list_rd_poison (list_rd_poison),
      .acc_rd_en      (acc_rd_en),
      .acc_rd_half    (acc_rd_half),
      .acc_rd_word    (acc_rd_word),
      .acc_rd_data    (acc_rd_data),
      .acc_rd_ue      (acc_rd_ue),
      .cnt_corrected  (cnt_corrected),
      .cnt_uncorrected(cnt_uncorrected),
      .inject_arm     (inject_arm),
      .inject         (inject),
      .inject_done    (inject_done)
  );

endmodule
