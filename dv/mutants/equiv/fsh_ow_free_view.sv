// Output writer with its free slot qualified by the free pulse

module fsh_ow_free_view
  import fsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic cmd_ow_job_valid,
    output logic ow_cmd_job_ready,
    input  job_t cmd_ow_job,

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

    input  logic    grad_ow_beat_valid,
    output logic    ow_grad_beat_ready,
    input  gwbeat_t grad_ow_beat,
    input  logic    grad_ow_end_valid,
    output logic    ow_grad_end_ready,
    input  gend_t   grad_ow_end,
    output logic    ow_grad_row_done,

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

    output logic                ow_cmd_end_valid,
    output jend_t               ow_cmd_end,
    input  logic  [STAMP_W-1:0] cmd_ow_cycle,
    output logic                ow_cmd_stray
);

  logic free_slot;

  fsh_ow u_ow (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .ow_flat_free_slot   (free_slot),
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

  // Mask the slot outside its pulse
  assign ow_flat_free_slot = ow_flat_free_valid & free_slot;

endmodule
