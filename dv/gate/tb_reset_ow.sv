// Output writer netlist reset

`timescale 1ns / 1ps

module tb_reset_ow;
  import fsh_pkg::*;

  `include "tb_reset_seq.svh"

  // Control inputs idle, data inputs unknown
  logic                         cmd_ow_job_valid = 1'b0;
  job_t                         cmd_ow_job = 'x;
  logic                         flat_ow_sample_valid = 1'b0;
  osample_t                     flat_ow_sample = 'x;
  logic                         flat_ow_rd_valid = 1'b0;
  logic     [   AXI_DATA_W-1:0] flat_ow_rd_data = 'x;
  logic                         grad_ow_beat_valid = 1'b0;
  gwbeat_t                      grad_ow_beat = 'x;
  logic                         grad_ow_end_valid = 1'b0;
  gend_t                        grad_ow_end = 'x;
  logic                         m_axi_wr_awready = 1'b0;
  logic                         m_axi_wr_wready = 1'b0;
  logic                         m_axi_wr_bvalid = 1'b0;
  logic     [     AXI_ID_W-1:0] m_axi_wr_bid = 'x;
  logic     [              1:0] m_axi_wr_bresp = 'x;
  logic     [      STAMP_W-1:0] cmd_ow_cycle = 'x;

  wire                          ow_cmd_job_ready;
  wire                          ow_flat_sample_ready;
  wire                          ow_flat_rd_valid;
  wire                          ow_flat_rd_slot;
  wire      [   OUT_BEAT_W-1:0] ow_flat_rd_beat;
  wire                          ow_flat_free_valid;
  wire                          ow_flat_free_slot;
  wire                          ow_grad_beat_ready;
  wire                          ow_grad_end_ready;
  wire                          ow_grad_row_done;
  wire                          m_axi_wr_awvalid;
  wire      [       ADDR_W-1:0] m_axi_wr_awaddr;
  wire      [     AXI_ID_W-1:0] m_axi_wr_awid;
  wire      [    AXI_LEN_W-1:0] m_axi_wr_awlen;
  wire      [              2:0] m_axi_wr_awsize;
  wire      [              1:0] m_axi_wr_awburst;
  wire                          m_axi_wr_wvalid;
  wire      [   AXI_DATA_W-1:0] m_axi_wr_wdata;
  wire      [   AXI_STRB_W-1:0] m_axi_wr_wstrb;
  wire                          m_axi_wr_wlast;
  wire                          m_axi_wr_bready;
  wire                          ow_cmd_end_valid;
  wire      [$bits(jend_t)-1:0] ow_cmd_end;
  wire                          ow_cmd_stray;

  fsh_ow dut (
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

  // Check every valid, ready and stray output
  task automatic check_controls();
    check_known("ow_cmd_job_ready", ow_cmd_job_ready);
    check_known("ow_flat_sample_ready", ow_flat_sample_ready);
    check_known("ow_flat_rd_valid", ow_flat_rd_valid);
    check_known("ow_flat_free_valid", ow_flat_free_valid);
    check_known("ow_grad_beat_ready", ow_grad_beat_ready);
    check_known("ow_grad_end_ready", ow_grad_end_ready);
    check_known("ow_grad_row_done", ow_grad_row_done);
    check_known("m_axi_wr_awvalid", m_axi_wr_awvalid);
    check_known("m_axi_wr_wvalid", m_axi_wr_wvalid);
    check_known("m_axi_wr_bready", m_axi_wr_bready);
    check_known("ow_cmd_end_valid", ow_cmd_end_valid);
    check_known("ow_cmd_stray", ow_cmd_stray);
  endtask

  initial begin
    run_reset();
    finish_reset("fsh_ow");
  end

endmodule
