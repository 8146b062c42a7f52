// Pinned hot-row cache

module fsh_hot
  import fsh_pkg::*;
  import fsh_secded_pkg::*;
#(
    parameter int HOT_SETS  = DEFAULT_HOT_SETS,
    parameter int HOT_WAYS  = DEFAULT_HOT_WAYS,
    parameter int HOT_BEATS = DEFAULT_HOT_BEATS,
    parameter int D_MAX     = DEFAULT_D_MAX
) (
    input logic clk,
    input logic rst_n,

    // Row requests from the index fetch
    input  logic    idx_hot_row_valid,
    output logic    hot_idx_row_ready,
    input  rowreq_t idx_hot_row,

    // Looked-up row requests to the issuer
    output logic    hot_issue_row_valid,
    input  logic    issue_hot_row_ready,
    output hotreq_t hot_issue_row,

    // Data-store reads of the reorder buffer
    input  logic [HOT_BANKS-1:0]                      rob_hot_rd_en,
    input  logic [HOT_BANKS-1:0][HOT_BANK_ADDR_W-1:0] rob_hot_rd_addr,
    input  logic [HOT_BANKS-1:0][  HOT_CODEWORDS-1:0] rob_hot_rd_check,
    output logic [HOT_BANKS-1:0][     AXI_DATA_W-1:0] hot_rob_rd_data,
    output logic [HOT_BANKS-1:0]                      hot_rob_rd_ue,

    // Rows written by a backward job
    input logic    grad_hot_upd_valid,
    input gwbeat_t grad_hot_upd,

    // Pin and unpin jobs
    input  logic    cmd_hot_job_valid,
    output logic    hot_cmd_job_ready,
    input  hotjob_t cmd_hot_job,
    output logic    hot_cmd_end_valid,
    output hotend_t hot_cmd_end,

    // Control reads
    output logic   hot_cmd_creq_valid,
    input  logic   cmd_hot_creq_ready,
    output creq_t  hot_cmd_creq,
    input  logic   rob_ctl_resp_valid,
    input  cresp_t rob_ctl_resp,

    // Registers
    output logic        [HOT_COUNTERS-1:0][HOT_COUNTER_W-1:0] hot_cmd_count,
    // ENTRIES and BEATS are read-only and have no clear
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [HOT_COUNTERS-1:0]                    cmd_hot_count_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              cmd_hot_inject_arm,
    input  hot_inject_t                                       cmd_hot_inject,
    output logic                                              hot_cmd_inject_done
);

  localparam int SET_W = $clog2(HOT_SETS);
  localparam int WAY_W = (HOT_WAYS > 1) ? $clog2(HOT_WAYS) : 1;
  localparam int SIDE_W = SECDED_DATA_W + SECDED_CHECK_W;
  localparam int ENTRY_CNT_W = $clog2(HOT_SETS * HOT_WAYS + 1);
  localparam int DATA_COUNT_W = $clog2(HOT_BANKS * HOT_CODEWORDS + 1);
  localparam int INC_W = DATA_COUNT_W + 1;

  // Tag store nets
  logic tags_rd_en;
  logic tags_rd_side_en;
  logic [SET_W-1:0] tags_rd_set;
  hot_tag_t [HOT_WAYS-1:0] tags_rd_tag;
  logic [HOT_WAYS-1:0] tags_rd_parity_ok;
  logic [HOT_WAYS-1:0] tags_rd_valid;
  logic [HOT_WAYS-1:0] tags_rd_busy;
  logic [HOT_WAYS-1:0][SIDE_W-1:0] tags_rd_side;
  logic [ENTRY_CNT_W-1:0] tags_entries;
  logic tags_inject_done;

  // Fill engine nets
  logic fill_active;
  logic fill_tag_rd_en;
  logic [SET_W-1:0] fill_tag_rd_set;
  logic fill_tag_wr_en;
  logic [SET_W-1:0] fill_tag_wr_set;
  logic [WAY_W-1:0] fill_tag_wr_way;
  hot_tag_t fill_tag_wr_tag;
  logic fill_side_wr_en;
  logic [SET_W-1:0] fill_side_wr_set;
  logic [WAY_W-1:0] fill_side_wr_way;
  logic [HOT_SB_W-1:0] fill_side_wr_data;
  logic fill_alloc_en;
  logic [SET_W-1:0] fill_alloc_set;
  logic [WAY_W-1:0] fill_alloc_way;
  logic fill_done_en;
  logic fill_done_ok;
  logic [SET_W-1:0] fill_done_set;
  logic [WAY_W-1:0] fill_done_way;
  logic fill_unpin_en;
  logic [SET_W-1:0] fill_unpin_set;
  logic [HOT_WAYS-1:0] fill_unpin_ways;
  logic fill_free_failed;
  logic fill_clear_all;
  logic fill_data_wr_en;
  logic [HOT_BEAT_W-1:0] fill_data_wr_beat;
  logic [AXI_DATA_W-1:0] fill_data_wr_data;
  logic fill_data_wr_from_read;
  logic [HOT_BEAT_W:0] fill_beats;

  // Lookup nets
  logic lookup_rd_en;
  logic lookup_rd_side_en;
  logic [SET_W-1:0] lookup_rd_set;
  logic count_lookup;
  logic count_hit;
  logic count_parity;
  logic count_side_corrected;
  logic count_side_ue;

  // Write-update nets
  logic upd_rd_en;
  logic [SET_W-1:0] upd_rd_set;
  logic upd_data_wr_en;
  logic [HOT_BEAT_W-1:0] upd_data_wr_beat;
  logic [AXI_DATA_W-1:0] upd_data_wr_data;
  logic count_updated;

  // Data store nets
  logic data_wr_en;
  logic [HOT_BEAT_W-1:0] data_wr_beat;
  logic [AXI_DATA_W-1:0] data_wr_data;
  logic data_wr_from_read;
  logic [DATA_COUNT_W-1:0] data_corrected;
  logic [DATA_COUNT_W-1:0] data_uncorrected;
  logic data_inject_done;

  // Lookup

  fsh_hot_lookup #(
      .HOT_SETS(HOT_SETS),
      .HOT_WAYS(HOT_WAYS)
  ) u_lookup (
      .clk                 (clk),
      .rst_n               (rst_n),
      .idx_hot_row_valid   (idx_hot_row_valid),
      .hot_idx_row_ready   (hot_idx_row_ready),
      .idx_hot_row         (idx_hot_row),
      .hot_issue_row_valid (hot_issue_row_valid),
      .issue_hot_row_ready (issue_hot_row_ready),
      .hot_issue_row       (hot_issue_row),
      .tag_rd_en           (lookup_rd_en),
      .tag_rd_side_en      (lookup_rd_side_en),
      .tag_rd_set          (lookup_rd_set),
      .tag_rd_tag          (tags_rd_tag),
      .tag_rd_parity_ok    (tags_rd_parity_ok),
      .tag_rd_valid        (tags_rd_valid),
      .tag_rd_side         (tags_rd_side),
      .count_lookup        (count_lookup),
      .count_hit           (count_hit),
      .count_parity        (count_parity),
      .count_side_corrected(count_side_corrected),
      .count_side_ue       (count_side_ue)
  );

  // Tag store

  // Hand the read port to the fill engine while its job runs. Lookups and
  // write-updates belong to different jobs, which never overlap.
  assign tags_rd_en      = fill_active ? fill_tag_rd_en : (lookup_rd_en || upd_rd_en);
  assign tags_rd_side_en = !fill_active && lookup_rd_side_en;
  assign tags_rd_set     = fill_active ? fill_tag_rd_set : (upd_rd_en ? upd_rd_set : lookup_rd_set);

  fsh_hot_tags #(
      .HOT_SETS(HOT_SETS),
      .HOT_WAYS(HOT_WAYS)
  ) u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (tags_rd_en),
      .rd_side_en  (tags_rd_side_en),
      .rd_set      (tags_rd_set),
      .rd_tag      (tags_rd_tag),
      .rd_parity_ok(tags_rd_parity_ok),
      .rd_valid    (tags_rd_valid),
      .rd_busy     (tags_rd_busy),
      .rd_side     (tags_rd_side),
      .tag_wr_en   (fill_tag_wr_en),
      .tag_wr_set  (fill_tag_wr_set),
      .tag_wr_way  (fill_tag_wr_way),
      .tag_wr_tag  (fill_tag_wr_tag),
      .side_wr_en  (fill_side_wr_en),
      .side_wr_set (fill_side_wr_set),
      .side_wr_way (fill_side_wr_way),
      .side_wr_data(fill_side_wr_data),
      .alloc_en    (fill_alloc_en),
      .alloc_set   (fill_alloc_set),
      .alloc_way   (fill_alloc_way),
      .done_en     (fill_done_en),
      .done_ok     (fill_done_ok),
      .done_set    (fill_done_set),
      .done_way    (fill_done_way),
      .unpin_en    (fill_unpin_en),
      .unpin_set   (fill_unpin_set),
      .unpin_ways  (fill_unpin_ways),
      .free_failed (fill_free_failed),
      .clear_all   (fill_clear_all),
      .entries     (tags_entries),
      .inject_arm  (cmd_hot_inject_arm && cmd_hot_inject.target inside {HOT_INJ_TAG, HOT_INJ_SIDE}),
      .inject      (cmd_hot_inject),
      .inject_done (tags_inject_done)
  );

  // Write-update

  fsh_hot_upd #(
      .HOT_SETS(HOT_SETS),
      .HOT_WAYS(HOT_WAYS)
  ) u_upd (
      .clk               (clk),
      .rst_n             (rst_n),
      .grad_hot_upd_valid(grad_hot_upd_valid),
      .grad_hot_upd      (grad_hot_upd),
      .tag_rd_en         (upd_rd_en),
      .tag_rd_set        (upd_rd_set),
      .tag_rd_tag        (tags_rd_tag),
      .tag_rd_parity_ok  (tags_rd_parity_ok),
      .tag_rd_valid      (tags_rd_valid),
      .data_wr_en        (upd_data_wr_en),
      .data_wr_beat      (upd_data_wr_beat),
      .data_wr_data      (upd_data_wr_data),
      .count_updated     (count_updated)
  );

  // Data store

  // The fill engine is idle during a backward job, so its writes and the
  // updates never meet. An update is no pin write and takes no injection.
  assign data_wr_en        = fill_data_wr_en || upd_data_wr_en;
  assign data_wr_beat      = upd_data_wr_en ? upd_data_wr_beat : fill_data_wr_beat;
  assign data_wr_data      = upd_data_wr_en ? upd_data_wr_data : fill_data_wr_data;
  assign data_wr_from_read = fill_data_wr_from_read && !upd_data_wr_en;

  fsh_hot_data #(
      .HOT_BEATS(HOT_BEATS)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_en         (rob_hot_rd_en),
      .rd_addr       (rob_hot_rd_addr),
      .rd_check      (rob_hot_rd_check),
      .rd_data       (hot_rob_rd_data),
      .rd_ue         (hot_rob_rd_ue),
      .rd_corrected  (data_corrected),
      .rd_uncorrected(data_uncorrected),
      .wr_en         (data_wr_en),
      .wr_beat       (data_wr_beat),
      .wr_data       (data_wr_data),
      .wr_from_read  (data_wr_from_read),
      .inject_arm    (cmd_hot_inject_arm && cmd_hot_inject.target == HOT_INJ_DATA),
      .inject        (cmd_hot_inject),
      .inject_done   (data_inject_done)
  );

  // Target 3 reaches neither store, so it stays armed
  assign hot_cmd_inject_done = tags_inject_done || data_inject_done;

  // Fill engine

  fsh_hot_fill #(
      .HOT_SETS (HOT_SETS),
      .HOT_WAYS (HOT_WAYS),
      .HOT_BEATS(HOT_BEATS),
      .D_MAX    (D_MAX)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (cmd_hot_job_valid),
      .job_ready        (hot_cmd_job_ready),
      .job              (cmd_hot_job),
      .end_valid        (hot_cmd_end_valid),
      .job_end          (hot_cmd_end),
      .active           (fill_active),
      .creq_valid       (hot_cmd_creq_valid),
      .creq_ready       (cmd_hot_creq_ready),
      .creq             (hot_cmd_creq),
      .resp_valid       (rob_ctl_resp_valid),
      .resp             (rob_ctl_resp),
      .tag_rd_en        (fill_tag_rd_en),
      .tag_rd_set       (fill_tag_rd_set),
      .tag_rd_tag       (tags_rd_tag),
      .tag_rd_valid     (tags_rd_valid),
      .tag_rd_busy      (tags_rd_busy),
      .tag_wr_en        (fill_tag_wr_en),
      .tag_wr_set       (fill_tag_wr_set),
      .tag_wr_way       (fill_tag_wr_way),
      .tag_wr_tag       (fill_tag_wr_tag),
      .side_wr_en       (fill_side_wr_en),
      .side_wr_set      (fill_side_wr_set),
      .side_wr_way      (fill_side_wr_way),
      .side_wr_data     (fill_side_wr_data),
      .alloc_en         (fill_alloc_en),
      .alloc_set        (fill_alloc_set),
      .alloc_way        (fill_alloc_way),
      .done_en          (fill_done_en),
      .done_ok          (fill_done_ok),
      .done_set         (fill_done_set),
      .done_way         (fill_done_way),
      .unpin_en         (fill_unpin_en),
      .unpin_set        (fill_unpin_set),
      .unpin_ways       (fill_unpin_ways),
      .free_failed      (fill_free_failed),
      .clear_all        (fill_clear_all),
      .data_wr_en       (fill_data_wr_en),
      .data_wr_beat     (fill_data_wr_beat),
      .data_wr_data     (fill_data_wr_data),
      .data_wr_from_read(fill_data_wr_from_read),
      .fill             (fill_beats)
  );

  // Counters

  // Add with saturation, a clear wins over a count in the same cycle
  for (genvar index = 0; index < HOT_COUNTERS; index++) begin : g_count
    if (index == HOT_CNT_ENTRIES) begin : g_entries
      assign hot_cmd_count[index] = HOT_COUNTER_W'(tags_entries);
    end else if (index == HOT_CNT_BEATS) begin : g_beats
      assign hot_cmd_count[index] = HOT_COUNTER_W'(fill_beats);
    end else begin : g_saturating
      logic [INC_W-1:0] inc;
      logic [HOT_COUNTER_W-1:0] count_q;
      logic [HOT_COUNTER_W:0] sum;

      always_comb begin
        case (hot_cnt_e'(index))
          HOT_CNT_LOOKUPS: inc = INC_W'(count_lookup);
          HOT_CNT_HITS: inc = INC_W'(count_hit);
          HOT_CNT_CORRECTED: inc = INC_W'(data_corrected) + INC_W'(count_side_corrected);
          HOT_CNT_UNCORRECTED: inc = INC_W'(data_uncorrected) + INC_W'(count_side_ue);
          HOT_CNT_UPDATED: inc = INC_W'(count_updated);
          default: inc = INC_W'(count_parity);
        endcase
      end

      assign sum = {1'b0, count_q} + (HOT_COUNTER_W + 1)'(inc);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (cmd_hot_count_clear[index]) begin
          count_q <= '0;
        end else if (inc != '0) begin
          count_q <= sum[HOT_COUNTER_W] ? '1 : sum[HOT_COUNTER_W-1:0];
        end
      end

      assign hot_cmd_count[index] = count_q;
    end
  end : g_count

endmodule
