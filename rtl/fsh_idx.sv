// Index fetch

module fsh_idx
  import fsh_pkg::*;
  import fsh_idx_pkg::*;
#(
    parameter int D_MAX = DEFAULT_D_MAX,
    parameter int F_MAX = DEFAULT_F_MAX
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the command processor
    input  logic cmd_idx_job_valid,
    output logic idx_cmd_job_ready,
    input  job_t cmd_idx_job,

    // Table RAM write
    input  logic                 cmd_idx_table_we,
    input  logic                 cmd_idx_table_half,
    input  logic   [TABLE_W-1:0] cmd_idx_table_index,
    input  table_t               cmd_idx_table,
    output logic   [        1:0] idx_cmd_half_free,

    // Control reads: offsets, indices, weights
    output logic   [2:0] idx_issue_creq_valid,
    input  logic   [2:0] issue_idx_creq_ready,
    output creq_t        idx_issue_creq      [3],
    input  logic         rob_ctl_resp_valid,
    input  cresp_t       rob_ctl_resp,

    // Row requests
    output logic    idx_issue_row_valid,
    input  logic    issue_idx_row_ready,
    output rowreq_t idx_issue_row,

    // Bag tokens
    output logic idx_rob_bag_valid,
    input  logic rob_idx_bag_ready,
    output bag_t idx_rob_bag,

    // Bag tokens and row requests of backward jobs
    output logic    idx_grad_bag_valid,
    input  logic    grad_idx_bag_ready,
    output bag_t    idx_grad_bag,
    output logic    idx_grad_row_valid,
    input  logic    grad_idx_row_ready,
    output rowreq_t idx_grad_row
);

  localparam int LIST_SLOTS = 128;
  localparam int LIST_ORDER_DEPTH = 64;
  localparam int LIST_DESC_DEPTH = 256;

  // The offset ring holds two blocks of the largest table count
  if (2 * (F_MAX - 1) > OFF_RING_DEPTH) begin : g_ring_check
    $error("fsh_idx: offset ring too small for F_MAX %0d", F_MAX);
  end
  if (D_MAX > DIM_STEP * (2 ** DIM_W)) begin : g_dim_check
    $error("fsh_idx: D_MAX %0d above the dim field", D_MAX);
  end

  // Job slots
  jinfo_t                       job_info_q               [MAX_JOBS];
  logic    [        ADDR_W-1:0] job_dense_addr           [MAX_JOBS];
  logic                         job_hot_lookup           [MAX_JOBS];
  logic                         job_push_ready;
  logic                         job_fire;
  logic                         order_valid;
  logic                         order_ready;
  logic    [         JOB_W-1:0] order_slot;
  logic    [               1:0] half_free_q;
  logic                         row_release_valid;
  logic                         row_release_half;

  // Control responses, registered once for all three requesters
  logic                         resp_valid_q;
  cresp_t                       resp_q;

  // Offset fetch to walker
  logic                         off_walk_blk_valid;
  logic                         walk_off_blk_ready;
  oblk_t                        off_walk_blk;
  logic    [OFF_RING_DEPTH-1:0] off_walk_ring_valid;
  logic    [OFF_RING_DEPTH-1:0] off_walk_ring_err;
  logic                         walk_off_ring_rd_en;
  logic    [    OFF_RING_W-1:0] walk_off_ring_rd_slot;
  logic                         walk_off_ring_head_rd_en;
  logic    [    OFF_RING_W-1:0] walk_off_ring_head_slot;
  logic    [    AXI_DATA_W-1:0] off_walk_ring_rd_data;
  logic    [  LIST_ENTRY_W-1:0] off_walk_ring_head_data;
  logic    [               1:0] walk_off_retire_valid;
  logic    [    OFF_RING_W-1:0] walk_off_retire_slot     [       2];
  logic    [    OFF_FREE_W-1:0] walk_off_free_count;

  // Walker outputs
  logic                         walk_bag_tok_valid;
  logic                         bag_walk_tok_ready;
  tokrec_t                      walk_bag_tok;
  logic                         walk_row_rec_valid;
  logic                         row_walk_rec_ready;
  rowrec_t                      walk_row_rec;
  logic                         walk_ilist_range_valid;
  logic                         ilist_walk_range_ready;
  lrange_t                      walk_ilist_range;
  logic                         walk_wlist_range_valid;
  logic                         wlist_walk_range_ready;
  lrange_t                      walk_wlist_range;

  // List entries
  logic                         ilist_row_entry_valid;
  logic                         row_ilist_entry_ready;
  lentry_t                      ilist_row_entry;
  logic                         wlist_row_entry_valid;
  logic                         row_wlist_entry_ready;
  lentry_t                      wlist_row_entry;

  logic                         bag_row_rows_sent;
  wtable_t                      table_walk_fields;
  rtable_t                      table_row_fields;
  jinfo_t                       job_push_info;

  // Accept jobs in order
  assign job_fire = cmd_idx_job_valid & job_push_ready;
  assign idx_cmd_job_ready = job_push_ready;

  always_comb begin
    job_push_info.batch        = cmd_idx_job.batch;
    job_push_info.last_feature = cmd_idx_job.last_feature;
    job_push_info.dim          = cmd_idx_job.dim;
    job_push_info.mode         = cmd_idx_job.mode;
    job_push_info.idx64        = cmd_idx_job.idx64;
    job_push_info.out_bf16     = cmd_idx_job.out_bf16;
    job_push_info.dense_first  = cmd_idx_job.dense_first;
    job_push_info.dense_bf16   = cmd_idx_job.dense_bf16;
    job_push_info.hot_lookup   = cmd_idx_job.hot_lookup;
    job_push_info.backward     = cmd_idx_job.backward;
    job_push_info.table_half   = cmd_idx_job.table_half;
    job_push_info.dense_addr   = cmd_idx_job.dense_addr;
  end

  always_ff @(posedge clk) begin
    if (job_fire) begin
      job_info_q[cmd_idx_job.job] <= job_push_info;
    end
  end

  for (genvar j = 0; j < MAX_JOBS; j++) begin : g_dense_addr
    assign job_dense_addr[j] = job_info_q[j].dense_addr;
    assign job_hot_lookup[j] = job_info_q[j].hot_lookup;
  end

  fsh_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(MAX_JOBS)
  ) u_order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cmd_idx_job_valid),
      .push_ready(job_push_ready),
      .push_data (cmd_idx_job.job),
      .pop_valid (order_valid),
      .pop_ready (order_ready),
      .pop_data  (order_slot),
      .level     ()
  );

  // Table RAM halves in use from the job token to the last row request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_free_q <= 2'b11;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (job_fire && (cmd_idx_job.table_half == 1'(h))) begin
          half_free_q[h] <= 1'b0;
        end else if (row_release_valid && (row_release_half == 1'(h))) begin
          half_free_q[h] <= 1'b1;
        end
      end
    end
  end

  assign idx_cmd_half_free = half_free_q;

  // Register control responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= rob_ctl_resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rob_ctl_resp_valid) begin
      resp_q <= rob_ctl_resp;
    end
  end

  // Table fields for each reader
  always_comb begin
    table_walk_fields.fmt         = cmd_idx_table.fmt;
    table_walk_fields.index_addr  = cmd_idx_table.index_addr;
    table_walk_fields.weight_addr = cmd_idx_table.weight_addr;
    table_row_fields.base         = cmd_idx_table.base;
    table_row_fields.rows         = cmd_idx_table.rows;
    table_row_fields.fmt          = cmd_idx_table.fmt;
  end

  // Offsets
  fsh_idx_off u_off (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (order_valid),
      .job_ready        (order_ready),
      .job_slot         (order_slot),
      .job_info         (job_info_q),
      .table_we         (cmd_idx_table_we),
      .table_half       (cmd_idx_table_half),
      .table_index      (cmd_idx_table_index),
      .table_offset_addr(cmd_idx_table.offset_addr),
      .creq_valid       (idx_issue_creq_valid[0]),
      .creq_ready       (issue_idx_creq_ready[0]),
      .creq             (idx_issue_creq[0]),
      .resp_valid       (resp_valid_q),
      .resp             (resp_q),
      .blk_valid        (off_walk_blk_valid),
      .blk_ready        (walk_off_blk_ready),
      .blk              (off_walk_blk),
      .ring_valid       (off_walk_ring_valid),
      .ring_err         (off_walk_ring_err),
      .ring_rd_en       (walk_off_ring_rd_en),
      .ring_rd_slot     (walk_off_ring_rd_slot),
      .ring_head_rd_en  (walk_off_ring_head_rd_en),
      .ring_head_slot   (walk_off_ring_head_slot),
      .ring_rd_data     (off_walk_ring_rd_data),
      .ring_head_data   (off_walk_ring_head_data),
      .ring_retire_valid(walk_off_retire_valid),
      .ring_retire_slot (walk_off_retire_slot),
      .ring_free_count  (walk_off_free_count)
  );

  // Bags in sample-major order
  fsh_idx_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_info         (job_info_q),
      .table_we         (cmd_idx_table_we),
      .table_half       (cmd_idx_table_half),
      .table_index      (cmd_idx_table_index),
      .table_fields     (table_walk_fields),
      .blk_valid        (off_walk_blk_valid),
      .blk_ready        (walk_off_blk_ready),
      .blk              (off_walk_blk),
      .ring_valid       (off_walk_ring_valid),
      .ring_err         (off_walk_ring_err),
      .ring_rd_en       (walk_off_ring_rd_en),
      .ring_rd_slot     (walk_off_ring_rd_slot),
      .ring_head_rd_en  (walk_off_ring_head_rd_en),
      .ring_head_slot   (walk_off_ring_head_slot),
      .ring_rd_data     (off_walk_ring_rd_data),
      .ring_head_data   (off_walk_ring_head_data),
      .ring_retire_valid(walk_off_retire_valid),
      .ring_retire_slot (walk_off_retire_slot),
      .ring_free_count  (walk_off_free_count),
      .tok_valid        (walk_bag_tok_valid),
      .tok_ready        (bag_walk_tok_ready),
      .tok              (walk_bag_tok),
      .rec_valid        (walk_row_rec_valid),
      .rec_ready        (row_walk_rec_ready),
      .rec              (walk_row_rec),
      .irange_valid     (walk_ilist_range_valid),
      .irange_ready     (ilist_walk_range_ready),
      .irange           (walk_ilist_range),
      .wrange_valid     (walk_wlist_range_valid),
      .wrange_ready     (wlist_walk_range_ready),
      .wrange           (walk_wlist_range)
  );

  // Index and weight lists
  fsh_idx_list #(
      .REQUESTER  (CREQ_INDICES),
      .SLOTS      (LIST_SLOTS),
      .ORDER_DEPTH(LIST_ORDER_DEPTH),
      .DESC_DEPTH (LIST_DESC_DEPTH)
  ) u_ilist (
      .clk        (clk),
      .rst_n      (rst_n),
      .range_valid(walk_ilist_range_valid),
      .range_ready(ilist_walk_range_ready),
      .range      (walk_ilist_range),
      .creq_valid (idx_issue_creq_valid[1]),
      .creq_ready (issue_idx_creq_ready[1]),
      .creq       (idx_issue_creq[1]),
      .resp_valid (resp_valid_q),
      .resp       (resp_q),
      .entry_valid(ilist_row_entry_valid),
      .entry_ready(row_ilist_entry_ready),
      .entry      (ilist_row_entry)
  );

  fsh_idx_list #(
      .REQUESTER  (CREQ_WEIGHTS),
      .SLOTS      (LIST_SLOTS),
      .ORDER_DEPTH(LIST_ORDER_DEPTH),
      .DESC_DEPTH (LIST_DESC_DEPTH)
  ) u_wlist (
      .clk        (clk),
      .rst_n      (rst_n),
      .range_valid(walk_wlist_range_valid),
      .range_ready(wlist_walk_range_ready),
      .range      (walk_wlist_range),
      .creq_valid (idx_issue_creq_valid[2]),
      .creq_ready (issue_idx_creq_ready[2]),
      .creq       (idx_issue_creq[2]),
      .resp_valid (resp_valid_q),
      .resp       (resp_q),
      .entry_valid(wlist_row_entry_valid),
      .entry_ready(row_wlist_entry_ready),
      .entry      (wlist_row_entry)
  );

  // Bag tokens
  fsh_idx_bag u_bag (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_info      (job_info_q),
      .tok_valid     (walk_bag_tok_valid),
      .tok_ready     (bag_walk_tok_ready),
      .tok           (walk_bag_tok),
      .bag_valid     (idx_rob_bag_valid),
      .bag_ready     (rob_idx_bag_ready),
      .bag           (idx_rob_bag),
      .grad_bag_valid(idx_grad_bag_valid),
      .grad_bag_ready(grad_idx_bag_ready),
      .grad_bag      (idx_grad_bag),
      .bag_rows_sent (bag_row_rows_sent)
  );

  // Row requests
  fsh_idx_row u_row (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_dense_addr(job_dense_addr),
      .job_hot_lookup(job_hot_lookup),
      .table_we      (cmd_idx_table_we),
      .table_half    (cmd_idx_table_half),
      .table_index   (cmd_idx_table_index),
      .table_fields  (table_row_fields),
      .rec_valid     (walk_row_rec_valid),
      .rec_ready     (row_walk_rec_ready),
      .rec           (walk_row_rec),
      .ient_valid    (ilist_row_entry_valid),
      .ient_ready    (row_ilist_entry_ready),
      .ient          (ilist_row_entry),
      .went_valid    (wlist_row_entry_valid),
      .went_ready    (row_wlist_entry_ready),
      .went          (wlist_row_entry),
      .bag_rows_sent (bag_row_rows_sent),
      .row_valid     (idx_issue_row_valid),
      .row_ready     (issue_idx_row_ready),
      .row           (idx_issue_row),
      .grad_row_valid(idx_grad_row_valid),
      .grad_row_ready(grad_idx_row_ready),
      .grad_row      (idx_grad_row),
      .release_valid (row_release_valid),
      .release_half  (row_release_half)
  );

endmodule
