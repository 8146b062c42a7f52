// Read ID checks

module fml_id_chk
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
  logic [P-1:0] ar_row;
  logic [P-1:0] r_row;

  always_comb begin
    for (int port = 0; port < P; port++) begin
      ar_row[port] = m_axi_rd_arvalid[port] && m_axi_rd_arready[port] &&
          !m_axi_rd_arid[port][AXI_ID_W-1];
      r_row[port] = m_axi_rd_rvalid[port] && m_axi_rd_rlast[port] && !m_axi_rd_rid[port][AXI_ID_W-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      for (int port = 0; port < P; port++) begin
        if (r_row[port]) live_q[port][m_axi_rd_rid[port][RD_ID_W-1:0]] <= 1'b0;
        if (ar_row[port]) live_q[port][m_axi_rd_arid[port][RD_ID_W-1:0]] <= 1'b1;
      end
    end
  end

  // A row-burst ID is issued only while it is not live, below IDS_PER_PORT,
  // for at most 17 beats within one page
  logic [P-1:0] id_ok;
  logic [P-1:0] burst_ok;

  always_comb begin
    for (int port = 0; port < P; port++) begin
      id_ok[port] = !ar_row[port] || (!live_q[port][m_axi_rd_arid[port][RD_ID_W-1:0]] &&
                                      int'(m_axi_rd_arid[port][RD_ID_W-1:0]) < IDS_PER_PORT);
      burst_ok[port] = !ar_row[port] || (int'(m_axi_rd_arlen[port]) < ROW_BEATS_MAX &&
          int'(m_axi_rd_araddr[port][11:BEAT_OFFSET_W]) + int'(m_axi_rd_arlen[port]) < PAGE_BEATS);
    end
  end

  always_comb begin : immediate
    if (rst_n) begin
      a_id_not_live : assert (id_ok == '1);
      a_id_burst : assert (burst_ok == '1);
    end
  end

`ifndef FORMAL
  // Same properties in concurrent form for simulation
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_id_not_live :
  assert property (id_ok == '1)
  else
    $error(
        "fml_id_chk: live or out-of-range row ID reissued, ports %b, IDs %h", ~id_ok, m_axi_rd_arid
    );

  a_id_burst :
  assert property (burst_ok == '1)
  else $error("fml_id_chk: row burst crosses a page or is too long, ports %b", ~burst_ok);
`endif

endmodule
