// Read memory stand-in

module fml_rd_mem
  import fsh_pkg::*;
#(
    parameter  int NUM_RD_PORTS = 2,
    parameter  int IDS_PER_PORT = 4,
    localparam int P            = NUM_RD_PORTS,
    localparam int ID_INDEX_W   = $clog2(IDS_PER_PORT)
) (
    input logic clk,
    input logic rst_n,

    // Free choices: which live burst sends a beat, and its response
    input logic [P-1:0]                 any_beat,
    input logic [P-1:0][ID_INDEX_W-1:0] any_beat_id,
    input logic [P-1:0][           1:0] any_rresp,

    input  logic [P-1:0]                m_axi_rd_arvalid,
    input  logic [P-1:0]                m_axi_rd_arready,
    input  logic [P-1:0][   ADDR_W-1:0] m_axi_rd_araddr,
    input  logic [P-1:0][ AXI_ID_W-1:0] m_axi_rd_arid,
    input  logic [P-1:0][AXI_LEN_W-1:0] m_axi_rd_arlen,
    output logic [P-1:0]                m_axi_rd_rvalid,
    output logic [P-1:0][ AXI_ID_W-1:0] m_axi_rd_rid,
    output logic [P-1:0][          1:0] m_axi_rd_rresp,
    output logic [P-1:0]                m_axi_rd_rlast
);

  logic [P-1:0][IDS_PER_PORT-1:0] live_q;
  logic [P-1:0][IDS_PER_PORT-1:0][AXI_LEN_W-1:0] left_q;

  // Send one beat of the chosen burst
  always_comb begin
    for (int port = 0; port < P; port++) begin
      m_axi_rd_rvalid[port] = rst_n && any_beat[port] && live_q[port][any_beat_id[port]];
      m_axi_rd_rid[port] = AXI_ID_W'(any_beat_id[port]);
      m_axi_rd_rresp[port] = any_rresp[port];
      m_axi_rd_rlast[port] = left_q[port][any_beat_id[port]] == '0;
    end
  end

  // Take row bursts, count their beats down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      left_q <= '0;
    end else begin
      for (int port = 0; port < P; port++) begin
        if (m_axi_rd_rvalid[port]) begin
          left_q[port][any_beat_id[port]] <= left_q[port][any_beat_id[port]] - AXI_LEN_W'(1);
          if (m_axi_rd_rlast[port]) live_q[port][any_beat_id[port]] <= 1'b0;
        end
        if (m_axi_rd_arvalid[port] && m_axi_rd_arready[port] && !m_axi_rd_arid[port][AXI_ID_W-1] &&
            int'(m_axi_rd_arid[port]) < IDS_PER_PORT) begin
          live_q[port][m_axi_rd_arid[port][ID_INDEX_W-1:0]] <= 1'b1;
          left_q[port][m_axi_rd_arid[port][ID_INDEX_W-1:0]] <= m_axi_rd_arlen[port];
        end
      end
    end
  end

endmodule
