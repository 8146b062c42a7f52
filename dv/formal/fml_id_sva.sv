// Read ID properties, concurrent form

module fml_id_sva
  import fsh_pkg::*;
#(
    parameter  int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter  int IDS_PER_PORT = DEFAULT_IDS_PER_PORT,
    localparam int P            = NUM_RD_PORTS
) (
    input logic clk,
    input logic rst_n,

    input logic [P-1:0]                m_axi_rd_arvalid,
    input logic [P-1:0]                m_axi_rd_arready,
    input logic [P-1:0][   ADDR_W-1:0] m_axi_rd_araddr,
    input logic [P-1:0][ AXI_ID_W-1:0] m_axi_rd_arid,
    input logic [P-1:0][AXI_LEN_W-1:0] m_axi_rd_arlen,
    input logic [P-1:0]                m_axi_rd_rvalid,
    input logic [P-1:0][ AXI_ID_W-1:0] m_axi_rd_rid,
    input logic [P-1:0]                m_axi_rd_rlast
);

  localparam int ROW_IDS = 1 << RD_ID_W;

  // Row bursts from the address handshake to the beat with RLAST
  logic [P-1:0][ROW_IDS-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int port = 0; port < P; port++) begin
        if (m_axi_rd_rvalid[port] && m_axi_rd_rlast[port] && !m_axi_rd_rid[port][AXI_ID_W-1]) begin
          live_q[port][m_axi_rd_rid[port][RD_ID_W-1:0]] <= 1'b0;
        end
        if (m_axi_rd_arvalid[port] && m_axi_rd_arready[port] && !m_axi_rd_arid[port][AXI_ID_W-1]) begin
          live_q[port][m_axi_rd_arid[port][RD_ID_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  for (genvar port = 0; port < P; port++) begin : g_port
    a_id_not_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_rd_arvalid[port] && m_axi_rd_arready[port] && !m_axi_rd_arid[port][AXI_ID_W-1] |->
        !live_q[port][m_axi_rd_arid[port][RD_ID_W-1:0]] &&
        int'(m_axi_rd_arid[port][RD_ID_W-1:0]) < IDS_PER_PORT)
    else $error("fml_id_sva: port %0d reissued live row ID %0d", port, m_axi_rd_arid[port]);

    a_id_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_rd_arvalid[port] && m_axi_rd_arready[port] && !m_axi_rd_arid[port][AXI_ID_W-1] |->
        int'(m_axi_rd_arlen[port]) < ROW_BEATS_MAX &&
        int'(m_axi_rd_araddr[port][11:BEAT_OFFSET_W]) + int'(m_axi_rd_arlen[port]) < PAGE_BEATS)
    else
      $error(
          "fml_id_sva: port %0d row burst of %0d beats crosses a page or is too long",
          port,
          int'(m_axi_rd_arlen[port]) + 1
      );
  end

endmodule
