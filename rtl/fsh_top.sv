// Feshie-EMB top level

module fsh_top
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

    // Read masters
    output logic [NUM_RD_PORTS-1:0]                 m_axi_rd_arvalid,
    input  logic [NUM_RD_PORTS-1:0]                 m_axi_rd_arready,
    output logic [NUM_RD_PORTS-1:0][    ADDR_W-1:0] m_axi_rd_araddr,
    output logic [NUM_RD_PORTS-1:0][  AXI_ID_W-1:0] m_axi_rd_arid,
    output logic [NUM_RD_PORTS-1:0][ AXI_LEN_W-1:0] m_axi_rd_arlen,
    output logic [NUM_RD_PORTS-1:0][           2:0] m_axi_rd_arsize,
    output logic [NUM_RD_PORTS-1:0][           1:0] m_axi_rd_arburst,
    input  logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rvalid,
    output logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rready,
    input  logic [NUM_RD_PORTS-1:0][  AXI_ID_W-1:0] m_axi_rd_rid,
    input  logic [NUM_RD_PORTS-1:0][AXI_DATA_W-1:0] m_axi_rd_rdata,
    input  logic [NUM_RD_PORTS-1:0][           1:0] m_axi_rd_rresp,
    input  logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rlast,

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
    input  logic [           1:0] m_axi_wr_bresp
);

  localparam int SPAD_CHUNKS = (D_MAX * ARRAY_N + POOL_LANES - 1) / POOL_LANES;
  localparam int SPAD_CHUNK_W = (SPAD_CHUNKS > 1) ? $clog2(SPAD_CHUNKS) : 1;
  localparam int SPAD_DATA_W = POOL_LANES * 16;

  logic                                                rst_n_sync;

  // Control reads
  logic                                                cmd_issue_creq_valid;
  logic                                                issue_cmd_creq_ready;
  creq_t                                               cmd_issue_creq;
  logic        [   CTRL_REQS-2:0]                      idx_issue_creq_valid;
  logic        [   CTRL_REQS-2:0]                      issue_idx_creq_ready;
  creq_t                                               idx_issue_creq           [CTRL_REQS-1];
  logic                                                issue_cmd_ar_valid;
  logic        [  CTRL_TAG_W-1:0]                      issue_cmd_ar_tag;
  logic                                                rob_ctl_resp_valid;
  cresp_t                                              rob_ctl_resp;

  // Jobs and tables
  logic                                                cmd_idx_job_valid;
  logic                                                idx_cmd_job_ready;
  job_t                                                cmd_idx_job;
  logic                                                cmd_idx_table_we;
  logic                                                cmd_idx_table_half;
  logic        [     TABLE_W-1:0]                      cmd_idx_table_index;
  table_t                                              cmd_idx_table;
  logic        [             1:0]                      idx_cmd_half_free;
  logic                                                cmd_ow_job_valid;
  logic                                                ow_cmd_job_ready;
  job_t                                                cmd_ow_job;
  logic                                                ow_cmd_end_valid;
  jend_t                                               ow_cmd_end;
  logic        [     STAMP_W-1:0]                      cmd_ow_cycle;

  // Rows and bags
  logic                                                idx_hot_row_valid;
  logic                                                hot_idx_row_ready;
  rowreq_t                                             idx_hot_row;
  logic                                                hot_issue_row_valid;
  logic                                                issue_hot_row_ready;
  hotreq_t                                             hot_issue_row;
  logic                                                idx_rob_bag_valid;
  logic                                                rob_idx_bag_ready;
  bag_t                                                idx_rob_bag;

  // Issuer and reorder buffer bookkeeping
  logic                                                issue_rob_alloc_valid;
  rob_alloc_t                                          issue_rob_alloc;
  logic        [NUM_RD_PORTS-1:0]                      issue_rob_burst_valid;
  rob_burst_t  [NUM_RD_PORTS-1:0]                      issue_rob_burst;
  logic                                                rob_issue_free_valid;
  rob_free_t                                           rob_issue_free;
  logic        [NUM_RD_PORTS-1:0]                      rob_issue_id_free_valid;
  logic        [NUM_RD_PORTS-1:0][        RD_ID_W-1:0] rob_issue_id_free_id;

  // Release pipeline
  logic                                                rob_deq_valid;
  rel_t                                                rob_deq_piece;
  logic                                                pool_pipe_en;
  logic                                                deq_pool_valid;
  dpiece_t                                             deq_pool_piece;
  logic                                                pool_spad_valid;
  logic                                                spad_pool_ready;
  pvec_t                                               pool_spad_vec;
  logic        [    SERIAL_W-1:0]                      spad_rob_granted;
  logic        [    SERIAL_W-1:0]                      spad_rob_written;

  // Scratchpad and interaction
  logic                                                spad_ia_start_valid;
  sample_t                                             spad_ia_start;
  logic                                                ia_spad_start_ready;
  logic                                                flat_spad_slot_free;
  logic                                                ia_spad_rd_valid;
  logic                                                ia_spad_rd_slot;
  logic        [      FEAT_W-1:0]                      ia_spad_rd_feature;
  logic        [SPAD_CHUNK_W-1:0]                      ia_spad_rd_chunk;
  logic        [     ARRAY_N-1:0]                      ia_spad_rd_mask;
  logic                                                spad_ia_rd_valid;
  logic        [ SPAD_DATA_W-1:0]                      spad_ia_rd_data;
  logic        [     ARRAY_N-1:0]                      spad_ia_rd_ue;
  logic                                                ia_spad_release;
  logic                                                ia_spad_release_slot;

  // Interaction to flatten
  logic                                                ia_flat_start_valid;
  sample_t                                             ia_flat_start;
  logic                                                ia_flat_row_valid;
  logic        [      FEAT_W-1:0]                      ia_flat_row_feature;
  logic        [      FEAT_W-1:0]                      ia_flat_row_col;
  logic        [     ARRAY_N-1:0]                      ia_flat_row_mask;
  logic        [  ARRAY_N*32-1:0]                      ia_flat_row_data;
  logic                                                ia_flat_dense_valid;
  logic        [             7:0]                      ia_flat_dense_index;
  logic        [            15:0]                      ia_flat_dense_data;
  logic                                                ia_flat_done_valid;
  sstat_t                                              ia_flat_done;

  // Flatten to output writer
  logic                                                flat_ow_sample_valid;
  logic                                                ow_flat_sample_ready;
  osample_t                                            flat_ow_sample;
  logic                                                ow_flat_rd_valid;
  logic                                                ow_flat_rd_slot;
  logic        [  OUT_BEAT_W-1:0]                      ow_flat_rd_beat;
  logic                                                flat_ow_rd_valid;
  logic        [  AXI_DATA_W-1:0]                      flat_ow_rd_data;
  logic                                                ow_flat_free_valid;
  logic                                                ow_flat_free_slot;

  // Status and ECC
  logic                                                rob_cmd_stray;
  logic                                                ow_cmd_stray;
  logic                                                cmd_spad_inject_arm;
  logic                                                cmd_spad_inject_two;
  logic        [             6:0]                      cmd_spad_inject_bit0;
  logic        [             6:0]                      cmd_spad_inject_bit1;
  logic                                                spad_cmd_inject_done;
  logic        [            31:0]                      spad_cmd_ecc_corrected;
  logic        [            31:0]                      spad_cmd_ecc_uncorrected;
  logic        [             1:0]                      cmd_spad_ecc_clear;

  // Hot-row cache
  logic                                                cmd_hot_job_valid;
  logic                                                hot_cmd_job_ready;
  hotjob_t                                             cmd_hot_job;
  logic                                                hot_cmd_end_valid;
  hotend_t                                             hot_cmd_end;
  logic                                                hot_cmd_creq_valid;
  logic                                                cmd_hot_creq_ready;
  creq_t                                               hot_cmd_creq;
  logic        [   HOT_BANKS-1:0]                      rob_hot_rd_en;
  logic        [   HOT_BANKS-1:0][HOT_BANK_ADDR_W-1:0] rob_hot_rd_addr;
  logic        [   HOT_BANKS-1:0][  HOT_CODEWORDS-1:0] rob_hot_rd_check;
  logic        [   HOT_BANKS-1:0][     AXI_DATA_W-1:0] hot_rob_rd_data;
  logic        [   HOT_BANKS-1:0]                      hot_rob_rd_ue;
  logic        [HOT_COUNTERS-1:0][  HOT_COUNTER_W-1:0] hot_cmd_count;
  logic        [HOT_COUNTERS-1:0]                      cmd_hot_count_clear;
  logic                                                cmd_hot_inject_arm;
  hot_inject_t                                         cmd_hot_inject;
  logic                                                hot_cmd_inject_done;

  // Gradient unit
  logic                                                cmd_grad_job_valid;
  logic                                                grad_cmd_job_ready;
  job_t                                                cmd_grad_job;
  logic                                                idx_grad_bag_valid;
  logic                                                grad_idx_bag_ready;
  bag_t                                                idx_grad_bag;
  logic                                                idx_grad_row_valid;
  logic                                                grad_idx_row_ready;
  rowreq_t                                             idx_grad_row;
  logic                                                grad_issue_rd_valid;
  logic                                                issue_grad_rd_ready;
  drd_t                                                grad_issue_rd;
  logic        [NUM_RD_PORTS-1:0]                      rob_grad_beat_valid;
  dbeat_t                                              rob_grad_beat            [NUM_RD_PORTS];
  logic                                                grad_ow_beat_valid;
  logic                                                ow_grad_beat_ready;
  gwbeat_t                                             grad_ow_beat;
  logic                                                grad_ow_end_valid;
  logic                                                ow_grad_end_ready;
  gend_t                                               grad_ow_end;
  logic                                                ow_grad_row_done;
  logic                                                grad_hot_upd_valid;
  gwbeat_t                                             grad_hot_upd;
  logic        [GRAD_COUNTERS-1:0][ GRAD_COUNTER_W-1:0] grad_cmd_count;
  logic        [GRAD_COUNTERS-1:0]                      cmd_grad_count_clear;
  logic                                                cmd_grad_inject_arm;
  grad_inject_t                                        cmd_grad_inject;
  logic                                                grad_cmd_inject_done;

  // Reset synchronizer
  fsh_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // Command processor
  fsh_cmd #(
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
  ) u_cmd (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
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
      .cmd_issue_creq_valid    (cmd_issue_creq_valid),
      .issue_cmd_creq_ready    (issue_cmd_creq_ready),
      .cmd_issue_creq          (cmd_issue_creq),
      .rob_ctl_resp_valid      (rob_ctl_resp_valid),
      .rob_ctl_resp            (rob_ctl_resp),
      .issue_cmd_ar_valid      (issue_cmd_ar_valid),
      .issue_cmd_ar_tag        (issue_cmd_ar_tag),
      .cmd_idx_job_valid       (cmd_idx_job_valid),
      .idx_cmd_job_ready       (idx_cmd_job_ready),
      .cmd_idx_job             (cmd_idx_job),
      .cmd_idx_table_we        (cmd_idx_table_we),
      .cmd_idx_table_half      (cmd_idx_table_half),
      .cmd_idx_table_index     (cmd_idx_table_index),
      .cmd_idx_table           (cmd_idx_table),
      .idx_cmd_half_free       (idx_cmd_half_free),
      .cmd_ow_job_valid        (cmd_ow_job_valid),
      .ow_cmd_job_ready        (ow_cmd_job_ready),
      .cmd_ow_job              (cmd_ow_job),
      .ow_cmd_end_valid        (ow_cmd_end_valid),
      .ow_cmd_end              (ow_cmd_end),
      .cmd_ow_cycle            (cmd_ow_cycle),
      .cmd_spad_inject_arm     (cmd_spad_inject_arm),
      .cmd_spad_inject_two     (cmd_spad_inject_two),
      .cmd_spad_inject_bit0    (cmd_spad_inject_bit0),
      .cmd_spad_inject_bit1    (cmd_spad_inject_bit1),
      .spad_cmd_inject_done    (spad_cmd_inject_done),
      .spad_cmd_ecc_corrected  (spad_cmd_ecc_corrected),
      .spad_cmd_ecc_uncorrected(spad_cmd_ecc_uncorrected),
      .cmd_spad_ecc_clear      (cmd_spad_ecc_clear),
      .cmd_hot_job_valid       (cmd_hot_job_valid),
      .hot_cmd_job_ready       (hot_cmd_job_ready),
      .cmd_hot_job             (cmd_hot_job),
      .hot_cmd_end_valid       (hot_cmd_end_valid),
      .hot_cmd_end             (hot_cmd_end),
      .hot_cmd_creq_valid      (hot_cmd_creq_valid),
      .cmd_hot_creq_ready      (cmd_hot_creq_ready),
      .hot_cmd_creq            (hot_cmd_creq),
      .hot_cmd_count           (hot_cmd_count),
      .cmd_hot_count_clear     (cmd_hot_count_clear),
      .cmd_hot_inject_arm      (cmd_hot_inject_arm),
      .cmd_hot_inject          (cmd_hot_inject),
      .hot_cmd_inject_done     (hot_cmd_inject_done),
      .cmd_grad_job_valid      (cmd_grad_job_valid),
      .grad_cmd_job_ready      (grad_cmd_job_ready),
      .cmd_grad_job            (cmd_grad_job),
      .grad_cmd_count          (grad_cmd_count),
      .cmd_grad_count_clear    (cmd_grad_count_clear),
      .cmd_grad_inject_arm     (cmd_grad_inject_arm),
      .cmd_grad_inject         (cmd_grad_inject),
      .grad_cmd_inject_done    (grad_cmd_inject_done),
      .rob_cmd_stray           (rob_cmd_stray),
      .ow_cmd_stray            (ow_cmd_stray)
  );

  // Index fetch
  fsh_idx #(
      .D_MAX(D_MAX),
      .F_MAX(F_MAX)
  ) u_idx (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cmd_idx_job_valid   (cmd_idx_job_valid),
      .idx_cmd_job_ready   (idx_cmd_job_ready),
      .cmd_idx_job         (cmd_idx_job),
      .cmd_idx_table_we    (cmd_idx_table_we),
      .cmd_idx_table_half  (cmd_idx_table_half),
      .cmd_idx_table_index (cmd_idx_table_index),
      .cmd_idx_table       (cmd_idx_table),
      .idx_cmd_half_free   (idx_cmd_half_free),
      .idx_issue_creq_valid(idx_issue_creq_valid),
      .issue_idx_creq_ready(issue_idx_creq_ready),
      .idx_issue_creq      (idx_issue_creq),
      .rob_ctl_resp_valid  (rob_ctl_resp_valid),
      .rob_ctl_resp        (rob_ctl_resp),
      .idx_issue_row_valid (idx_hot_row_valid),
      .issue_idx_row_ready (hot_idx_row_ready),
      .idx_issue_row       (idx_hot_row),
      .idx_rob_bag_valid   (idx_rob_bag_valid),
      .rob_idx_bag_ready   (rob_idx_bag_ready),
      .idx_rob_bag         (idx_rob_bag),
      .idx_grad_bag_valid  (idx_grad_bag_valid),
      .grad_idx_bag_ready  (grad_idx_bag_ready),
      .idx_grad_bag        (idx_grad_bag),
      .idx_grad_row_valid  (idx_grad_row_valid),
      .grad_idx_row_ready  (grad_idx_row_ready),
      .idx_grad_row        (idx_grad_row)
  );

  // Hot-row cache
  fsh_hot #(
      .HOT_SETS (HOT_SETS),
      .HOT_WAYS (HOT_WAYS),
      .HOT_BEATS(HOT_BEATS),
      .D_MAX    (D_MAX)
  ) u_hot (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .idx_hot_row_valid  (idx_hot_row_valid),
      .hot_idx_row_ready  (hot_idx_row_ready),
      .idx_hot_row        (idx_hot_row),
      .hot_issue_row_valid(hot_issue_row_valid),
      .issue_hot_row_ready(issue_hot_row_ready),
      .hot_issue_row      (hot_issue_row),
      .rob_hot_rd_en      (rob_hot_rd_en),
      .rob_hot_rd_addr    (rob_hot_rd_addr),
      .rob_hot_rd_check   (rob_hot_rd_check),
      .hot_rob_rd_data    (hot_rob_rd_data),
      .hot_rob_rd_ue      (hot_rob_rd_ue),
      .grad_hot_upd_valid (grad_hot_upd_valid),
      .grad_hot_upd       (grad_hot_upd),
      .cmd_hot_job_valid  (cmd_hot_job_valid),
      .hot_cmd_job_ready  (hot_cmd_job_ready),
      .cmd_hot_job        (cmd_hot_job),
      .hot_cmd_end_valid  (hot_cmd_end_valid),
      .hot_cmd_end        (hot_cmd_end),
      .hot_cmd_creq_valid (hot_cmd_creq_valid),
      .cmd_hot_creq_ready (cmd_hot_creq_ready),
      .hot_cmd_creq       (hot_cmd_creq),
      .rob_ctl_resp_valid (rob_ctl_resp_valid),
      .rob_ctl_resp       (rob_ctl_resp),
      .hot_cmd_count      (hot_cmd_count),
      .cmd_hot_count_clear(cmd_hot_count_clear),
      .cmd_hot_inject_arm (cmd_hot_inject_arm),
      .cmd_hot_inject     (cmd_hot_inject),
      .hot_cmd_inject_done(hot_cmd_inject_done)
  );

  // Row request issuer
  fsh_issue #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .hot_issue_row_valid    (hot_issue_row_valid),
      .issue_hot_row_ready    (issue_hot_row_ready),
      .hot_issue_row          (hot_issue_row),
      .grad_issue_rd_valid    (grad_issue_rd_valid),
      .issue_grad_rd_ready    (issue_grad_rd_ready),
      .grad_issue_rd          (grad_issue_rd),
      .cmd_issue_creq_valid   (cmd_issue_creq_valid),
      .issue_cmd_creq_ready   (issue_cmd_creq_ready),
      .cmd_issue_creq         (cmd_issue_creq),
      .idx_issue_creq_valid   (idx_issue_creq_valid),
      .issue_idx_creq_ready   (issue_idx_creq_ready),
      .idx_issue_creq         (idx_issue_creq),
      .issue_cmd_ar_valid     (issue_cmd_ar_valid),
      .issue_cmd_ar_tag       (issue_cmd_ar_tag),
      .m_axi_rd_arvalid       (m_axi_rd_arvalid),
      .m_axi_rd_arready       (m_axi_rd_arready),
      .m_axi_rd_araddr        (m_axi_rd_araddr),
      .m_axi_rd_arid          (m_axi_rd_arid),
      .m_axi_rd_arlen         (m_axi_rd_arlen),
      .m_axi_rd_arsize        (m_axi_rd_arsize),
      .m_axi_rd_arburst       (m_axi_rd_arburst),
      .issue_rob_alloc_valid  (issue_rob_alloc_valid),
      .issue_rob_alloc        (issue_rob_alloc),
      .issue_rob_burst_valid  (issue_rob_burst_valid),
      .issue_rob_burst        (issue_rob_burst),
      .rob_issue_free_valid   (rob_issue_free_valid),
      .rob_issue_free         (rob_issue_free),
      .rob_issue_id_free_valid(rob_issue_id_free_valid),
      .rob_issue_id_free_id   (rob_issue_id_free_id)
  );

  // Reorder buffer
  fsh_rob #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_rob (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .m_axi_rd_rvalid        (m_axi_rd_rvalid),
      .m_axi_rd_rready        (m_axi_rd_rready),
      .m_axi_rd_rid           (m_axi_rd_rid),
      .m_axi_rd_rdata         (m_axi_rd_rdata),
      .m_axi_rd_rresp         (m_axi_rd_rresp),
      .m_axi_rd_rlast         (m_axi_rd_rlast),
      .rob_ctl_resp_valid     (rob_ctl_resp_valid),
      .rob_ctl_resp           (rob_ctl_resp),
      .rob_grad_beat_valid    (rob_grad_beat_valid),
      .rob_grad_beat          (rob_grad_beat),
      .idx_rob_bag_valid      (idx_rob_bag_valid),
      .rob_idx_bag_ready      (rob_idx_bag_ready),
      .idx_rob_bag            (idx_rob_bag),
      .rob_deq_valid          (rob_deq_valid),
      .rob_deq_piece          (rob_deq_piece),
      .pool_pipe_en           (pool_pipe_en),
      .spad_rob_granted       (spad_rob_granted),
      .spad_rob_written       (spad_rob_written),
      .rob_cmd_stray          (rob_cmd_stray),
      .rob_hot_rd_en          (rob_hot_rd_en),
      .rob_hot_rd_addr        (rob_hot_rd_addr),
      .rob_hot_rd_check       (rob_hot_rd_check),
      .hot_rob_rd_data        (hot_rob_rd_data),
      .hot_rob_rd_ue          (hot_rob_rd_ue),
      .issue_rob_alloc_valid  (issue_rob_alloc_valid),
      .issue_rob_alloc        (issue_rob_alloc),
      .issue_rob_burst_valid  (issue_rob_burst_valid),
      .issue_rob_burst        (issue_rob_burst),
      .rob_issue_free_valid   (rob_issue_free_valid),
      .rob_issue_free         (rob_issue_free),
      .rob_issue_id_free_valid(rob_issue_id_free_valid),
      .rob_issue_id_free_id   (rob_issue_id_free_id)
  );

  // Dequantizer
  fsh_deq u_deq (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .pool_pipe_en  (pool_pipe_en),
      .rob_deq_valid (rob_deq_valid),
      .rob_deq_piece (rob_deq_piece),
      .deq_pool_valid(deq_pool_valid),
      .deq_pool_piece(deq_pool_piece)
  );

  // Pooling unit
  fsh_pool u_pool (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .deq_pool_valid (deq_pool_valid),
      .deq_pool_piece (deq_pool_piece),
      .pool_pipe_en   (pool_pipe_en),
      .pool_spad_valid(pool_spad_valid),
      .spad_pool_ready(spad_pool_ready),
      .pool_spad_vec  (pool_spad_vec)
  );

  // Scratchpad
  fsh_spad #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_spad (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .pool_spad_valid         (pool_spad_valid),
      .spad_pool_ready         (spad_pool_ready),
      .pool_spad_vec           (pool_spad_vec),
      .spad_rob_granted        (spad_rob_granted),
      .spad_rob_written        (spad_rob_written),
      .spad_ia_start_valid     (spad_ia_start_valid),
      .spad_ia_start           (spad_ia_start),
      .ia_spad_start_ready     (ia_spad_start_ready),
      .flat_spad_slot_free     (flat_spad_slot_free),
      .ia_spad_rd_valid        (ia_spad_rd_valid),
      .ia_spad_rd_slot         (ia_spad_rd_slot),
      .ia_spad_rd_feature      (ia_spad_rd_feature),
      .ia_spad_rd_chunk        (ia_spad_rd_chunk),
      .ia_spad_rd_mask         (ia_spad_rd_mask),
      .spad_ia_rd_valid        (spad_ia_rd_valid),
      .spad_ia_rd_data         (spad_ia_rd_data),
      .spad_ia_rd_ue           (spad_ia_rd_ue),
      .ia_spad_release         (ia_spad_release),
      .ia_spad_release_slot    (ia_spad_release_slot),
      .cmd_spad_inject_arm     (cmd_spad_inject_arm),
      .cmd_spad_inject_two     (cmd_spad_inject_two),
      .cmd_spad_inject_bit0    (cmd_spad_inject_bit0),
      .cmd_spad_inject_bit1    (cmd_spad_inject_bit1),
      .spad_cmd_inject_done    (spad_cmd_inject_done),
      .spad_cmd_ecc_corrected  (spad_cmd_ecc_corrected),
      .spad_cmd_ecc_uncorrected(spad_cmd_ecc_uncorrected),
      .cmd_spad_ecc_clear      (cmd_spad_ecc_clear)
  );

  // Interaction array
  fsh_ia #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_ia (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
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
      .ia_spad_release     (ia_spad_release),
      .ia_spad_release_slot(ia_spad_release_slot),
      .ia_flat_start_valid (ia_flat_start_valid),
      .ia_flat_start       (ia_flat_start),
      .ia_flat_row_valid   (ia_flat_row_valid),
      .ia_flat_row_feature (ia_flat_row_feature),
      .ia_flat_row_col     (ia_flat_row_col),
      .ia_flat_row_mask    (ia_flat_row_mask),
      .ia_flat_row_data    (ia_flat_row_data),
      .ia_flat_dense_valid (ia_flat_dense_valid),
      .ia_flat_dense_index (ia_flat_dense_index),
      .ia_flat_dense_data  (ia_flat_dense_data),
      .ia_flat_done_valid  (ia_flat_done_valid),
      .ia_flat_done        (ia_flat_done)
  );

  // Flatten and output buffer
  fsh_flat #(
      .ARRAY_N(ARRAY_N),
      .D_MAX  (D_MAX),
      .F_MAX  (F_MAX)
  ) u_flat (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .spad_ia_start_valid (spad_ia_start_valid),
      .spad_ia_start       (spad_ia_start),
      .flat_spad_slot_free (flat_spad_slot_free),
      .ia_flat_start_valid (ia_flat_start_valid),
      .ia_flat_start       (ia_flat_start),
      .ia_flat_row_valid   (ia_flat_row_valid),
      .ia_flat_row_feature (ia_flat_row_feature),
      .ia_flat_row_col     (ia_flat_row_col),
      .ia_flat_row_mask    (ia_flat_row_mask),
      .ia_flat_row_data    (ia_flat_row_data),
      .ia_flat_dense_valid (ia_flat_dense_valid),
      .ia_flat_dense_index (ia_flat_dense_index),
      .ia_flat_dense_data  (ia_flat_dense_data),
      .ia_flat_done_valid  (ia_flat_done_valid),
      .ia_flat_done        (ia_flat_done),
      .flat_ow_sample_valid(flat_ow_sample_valid),
      .ow_flat_sample_ready(ow_flat_sample_ready),
      .flat_ow_sample      (flat_ow_sample),
      .ow_flat_rd_valid    (ow_flat_rd_valid),
      .ow_flat_rd_slot     (ow_flat_rd_slot),
      .ow_flat_rd_beat     (ow_flat_rd_beat),
      .flat_ow_rd_valid    (flat_ow_rd_valid),
      .flat_ow_rd_data     (flat_ow_rd_data),
      .ow_flat_free_valid  (ow_flat_free_valid),
      .ow_flat_free_slot   (ow_flat_free_slot)
  );

  // Output writer
  fsh_ow u_ow (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cmd_ow_job_valid    (cmd_ow_job_valid),
      .ow_cmd_job_ready    (ow_cmd_job_ready),
      .cmd_ow_job          (cmd_ow_job),
      .flat_ow_sample_valid(flat_ow_sample_valid),
      .ow_flat_sample_ready(ow_flat_sample_ready),
      .flat_ow_sample      (flat_ow_sample),
      .ow_flat_rd_valid    (ow_flat_rd_valid),
      .ow_flat_rd_slot     (ow_flat_rd_slot),
      .ow_flat_rd_beat     (ow_flat_rd_beat),
      .flat_ow_rd_valid    (flat_ow_rd_valid),
      .flat_ow_rd_data     (flat_ow_rd_data),
      .ow_flat_free_valid  (ow_flat_free_valid),
      .ow_flat_free_slot   (ow_flat_free_slot),
      .grad_ow_beat_valid  (grad_ow_beat_valid),
      .ow_grad_beat_ready  (ow_grad_beat_ready),
      .grad_ow_beat        (grad_ow_beat),
      .grad_ow_end_valid   (grad_ow_end_valid),
      .ow_grad_end_ready   (ow_grad_end_ready),
      .grad_ow_end         (grad_ow_end),
      .ow_grad_row_done    (ow_grad_row_done),
      .m_axi_wr_awvalid    (m_axi_wr_awvalid),
      .m_axi_wr_awready    (m_axi_wr_awready),
      .m_axi_wr_awaddr     (m_axi_wr_awaddr),
      .m_axi_wr_awid       (m_axi_wr_awid),
      .m_axi_wr_awlen      (m_axi_wr_awlen),
      .m_axi_wr_awsize     (m_axi_wr_awsize),
      .m_axi_wr_awburst    (m_axi_wr_awburst),
      .m_axi_wr_wvalid     (m_axi_wr_wvalid),
      .m_axi_wr_wready     (m_axi_wr_wready),
      .m_axi_wr_wdata      (m_axi_wr_wdata),
      .m_axi_wr_wstrb      (m_axi_wr_wstrb),
      .m_axi_wr_wlast      (m_axi_wr_wlast),
      .m_axi_wr_bvalid     (m_axi_wr_bvalid),
      .m_axi_wr_bready     (m_axi_wr_bready),
      .m_axi_wr_bid        (m_axi_wr_bid),
      .m_axi_wr_bresp      (m_axi_wr_bresp),
      .ow_cmd_end_valid    (ow_cmd_end_valid),
      .ow_cmd_end          (ow_cmd_end),
      .cmd_ow_cycle        (cmd_ow_cycle),
      .ow_cmd_stray        (ow_cmd_stray)
  );

  // Gradient unit
  fsh_grad #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .D_MAX       (D_MAX),
      .GRAD_WORDS  (GRAD_WORDS),
      .GRAD_SETS   (GRAD_SETS),
      .GRAD_WAYS   (GRAD_WAYS)
  ) u_grad (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .cmd_grad_job_valid  (cmd_grad_job_valid),
      .grad_cmd_job_ready  (grad_cmd_job_ready),
      .cmd_grad_job        (cmd_grad_job),
      .idx_grad_bag_valid  (idx_grad_bag_valid),
      .grad_idx_bag_ready  (grad_idx_bag_ready),
      .idx_grad_bag        (idx_grad_bag),
      .idx_grad_row_valid  (idx_grad_row_valid),
      .grad_idx_row_ready  (grad_idx_row_ready),
      .idx_grad_row        (idx_grad_row),
      .grad_issue_rd_valid (grad_issue_rd_valid),
      .issue_grad_rd_ready (issue_grad_rd_ready),
      .grad_issue_rd       (grad_issue_rd),
      .rob_grad_beat_valid (rob_grad_beat_valid),
      .rob_grad_beat       (rob_grad_beat),
      .grad_ow_beat_valid  (grad_ow_beat_valid),
      .ow_grad_beat_ready  (ow_grad_beat_ready),
      .grad_ow_beat        (grad_ow_beat),
      .grad_ow_end_valid   (grad_ow_end_valid),
      .ow_grad_end_ready   (ow_grad_end_ready),
      .grad_ow_end         (grad_ow_end),
      .ow_grad_row_done    (ow_grad_row_done),
      .grad_hot_upd_valid  (grad_hot_upd_valid),
      .grad_hot_upd        (grad_hot_upd),
      .grad_cmd_count      (grad_cmd_count),
      .cmd_grad_count_clear(cmd_grad_count_clear),
      .cmd_grad_inject_arm (cmd_grad_inject_arm),
      .cmd_grad_inject     (cmd_grad_inject),
      .grad_cmd_inject_done(grad_cmd_inject_done)
  );

endmodule
