// Feshie-EMB top level

module fsh_top
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT,
    parameter int ARRAY_N      = DEFAULT_ARRAY_N,
    parameter int D_MAX        = DEFAULT_D_MAX,
    parameter int F_MAX        = DEFAULT_F_MAX
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    irq,

    // Register slave
    input  logic                                    s_axil_awvalid,
    output logic                                    s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0]                  s_axil_awaddr,
    input  logic [2:0]                              s_axil_awprot,
    input  logic                                    s_axil_wvalid,
    output logic                                    s_axil_wready,
    input  logic [AXIL_DATA_W-1:0]                  s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0]                s_axil_wstrb,
    output logic                                    s_axil_bvalid,
    input  logic                                    s_axil_bready,
    output logic [1:0]                              s_axil_bresp,
    input  logic                                    s_axil_arvalid,
    output logic                                    s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0]                  s_axil_araddr,
    input  logic [2:0]                              s_axil_arprot,
    output logic                                    s_axil_rvalid,
    input  logic                                    s_axil_rready,
    output logic [AXIL_DATA_W-1:0]                  s_axil_rdata,
    output logic [1:0]                              s_axil_rresp,

    // Read masters
    output logic [NUM_RD_PORTS-1:0]                 m_axi_rd_arvalid,
    input  logic [NUM_RD_PORTS-1:0]                 m_axi_rd_arready,
    output logic [NUM_RD_PORTS-1:0][ADDR_W-1:0]     m_axi_rd_araddr,
    output logic [NUM_RD_PORTS-1:0][AXI_ID_W-1:0]   m_axi_rd_arid,
    output logic [NUM_RD_PORTS-1:0][AXI_LEN_W-1:0]  m_axi_rd_arlen,
    output logic [NUM_RD_PORTS-1:0][2:0]            m_axi_rd_arsize,
    output logic [NUM_RD_PORTS-1:0][1:0]            m_axi_rd_arburst,
    input  logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rvalid,
    output logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rready,
    input  logic [NUM_RD_PORTS-1:0][AXI_ID_W-1:0]   m_axi_rd_rid,
    input  logic [NUM_RD_PORTS-1:0][AXI_DATA_W-1:0] m_axi_rd_rdata,
    input  logic [NUM_RD_PORTS-1:0][1:0]            m_axi_rd_rresp,
    input  logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rlast,

    // Write master
    output logic                                    m_axi_wr_awvalid,
    input  logic                                    m_axi_wr_awready,
    output logic [ADDR_W-1:0]                       m_axi_wr_awaddr,
    output logic [AXI_ID_W-1:0]                     m_axi_wr_awid,
    output logic [AXI_LEN_W-1:0]                    m_axi_wr_awlen,
    output logic [2:0]                              m_axi_wr_awsize,
    output logic [1:0]                              m_axi_wr_awburst,
    output logic                                    m_axi_wr_wvalid,
    input  logic                                    m_axi_wr_wready,
    output logic [AXI_DATA_W-1:0]                   m_axi_wr_wdata,
    output logic [AXI_STRB_W-1:0]                   m_axi_wr_wstrb,
    output logic                                    m_axi_wr_wlast,
    input  logic                                    m_axi_wr_bvalid,
    output logic                                    m_axi_wr_bready,
    input  logic [AXI_ID_W-1:0]                     m_axi_wr_bid,
    input  logic [1:0]                              m_axi_wr_bresp
);

endmodule
