// AXI4 read port checker

module fsh_axi_rd_chk
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [NUM_RD_PORTS-1:0]                 arvalid,
    input logic [NUM_RD_PORTS-1:0]                 arready,
    input logic [NUM_RD_PORTS-1:0][    ADDR_W-1:0] araddr,
    input logic [NUM_RD_PORTS-1:0][  AXI_ID_W-1:0] arid,
    input logic [NUM_RD_PORTS-1:0][ AXI_LEN_W-1:0] arlen,
    input logic [NUM_RD_PORTS-1:0][           2:0] arsize,
    input logic [NUM_RD_PORTS-1:0][           1:0] arburst,
    input logic [NUM_RD_PORTS-1:0]                 rvalid,
    input logic [NUM_RD_PORTS-1:0]                 rready,
    input logic [NUM_RD_PORTS-1:0][  AXI_ID_W-1:0] rid,
    input logic [NUM_RD_PORTS-1:0][AXI_DATA_W-1:0] rdata,
    input logic [NUM_RD_PORTS-1:0][           1:0] rresp,
    input logic [NUM_RD_PORTS-1:0]                 rlast
);

  // Limits of the interface specification
  localparam int ROW_LEN_MAX = 16;
  localparam int CTRL_LEN_MAX = 15;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // Model the two-flop reset synchronizer of the engine
  logic out_of_reset;

  fsh_rst_sync_model u_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  default clocking cb @(posedge clk);
  endclocking

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_port

    // Quiet in reset, ready outside it
    a_reset_quiet :
    assert property (disable iff (1'b0) edge_seen && !out_of_reset |-> !arvalid[p] && !rready[p])
    else $error("fsh_axi_rd_chk: port %0d ARVALID or RREADY high in reset", p);

    a_rready_high :
    assert property (disable iff (!rst_n) out_of_reset |-> rready[p])
    else $error("fsh_axi_rd_chk: port %0d RREADY low outside reset", p);

    // Address held until taken
    a_ar_hold :
    assert property (disable iff (!rst_n) arvalid[p] && !arready[p] |=> arvalid[p] && $stable(
        araddr[p]
    ) && $stable(
        arid[p]
    ) && $stable(
        arlen[p]
    ) && $stable(
        arsize[p]
    ) && $stable(
        arburst[p]
    ))
    else $error("fsh_axi_rd_chk: port %0d AR changed while stalled", p);

    // Burst shape
    a_ar_size :
    assert property (disable iff (!rst_n) arvalid[p] |-> arsize[p] == AXI_SIZE_64B && arburst[p] == AXI_BURST_INCR)
    else $error("fsh_axi_rd_chk: port %0d ARSIZE %0d ARBURST %0d", p, arsize[p], arburst[p]);

    a_ar_aligned :
    assert property (disable iff (!rst_n) arvalid[p] |-> araddr[p][BEAT_OFFSET_W-1:0] == '0)
    else $error("fsh_axi_rd_chk: port %0d ARADDR 0x%h not beat aligned", p, araddr[p]);

    a_ar_page :
    assert property (disable iff (!rst_n)
      arvalid[p] |-> 32'(araddr[p][11:BEAT_OFFSET_W]) + 32'(arlen[p]) < PAGE_BEATS)
    else
      $error(
          "fsh_axi_rd_chk: port %0d burst at 0x%h length %0d crosses 4 KB",
          p,
          araddr[p],
          arlen[p] + 1
      );

    a_row_len :
    assert property (disable iff (!rst_n) arvalid[p] && !arid[p][6] |-> arlen[p] <= ROW_LEN_MAX)
    else $error("fsh_axi_rd_chk: port %0d row burst of %0d beats", p, arlen[p] + 1);

    a_row_id :
    assert property (disable iff (!rst_n) arvalid[p] && !arid[p][6] |-> 32'(arid[p][5:0]) < IDS_PER_PORT)
    else $error("fsh_axi_rd_chk: port %0d row-burst ID %0d", p, arid[p][5:0]);

    if (p == 0) begin : g_control
      a_ctrl_len :
      assert property (disable iff (!rst_n) arvalid[p] && arid[p][6] |-> arlen[p] <= CTRL_LEN_MAX)
      else $error("fsh_axi_rd_chk: control read of %0d beats", arlen[p] + 1);
    end else begin : g_no_control
      a_ctrl_port :
      assert property (disable iff (!rst_n) arvalid[p] |-> !arid[p][6])
      else $error("fsh_axi_rd_chk: control read on port %0d", p);
    end

    // Memory side: beats held until taken
    a_r_hold :
    assert property (disable iff (!rst_n) rvalid[p] && !rready[p] |=> rvalid[p] && $stable(
        rid[p]
    ) && $stable(
        rdata[p]
    ) && $stable(
        rresp[p]
    ) && $stable(
        rlast[p]
    ))
    else $error("fsh_axi_rd_chk: port %0d R changed while stalled", p);
  end

  // Cover points

  // Count bursts without their last beat, on each port and ID. The counts clear on a clock
  // edge in reset, so the first edge of a reset still sees the bursts left open.
  localparam int ID_COUNT = 2 ** AXI_ID_W;

  int unsigned open_by_id[NUM_RD_PORTS][ID_COUNT];
  int open_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (open_by_id[p, id]) open_by_id[p][id] = 0;
      open_q <= 0;
    end else begin
      int open;
      open = open_q;
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (arvalid[p] && arready[p]) begin
          open_by_id[p][arid[p]]++;
          open++;
        end

        // Count a last beat only on an ID with a burst open, because the engine drops any other
        if (rvalid[p] && rready[p] && rlast[p] && open_by_id[p][rid[p]] != 0) begin
          open_by_id[p][rid[p]]--;
          open--;
        end
      end
      open_q <= open;
    end
  end

  c_rd_reset_outstanding :
  cover property (disable iff (1'b0) edge_seen && !rst_n && open_q > 0);

endmodule

bind fsh_top fsh_axi_rd_chk #(
    .NUM_RD_PORTS(NUM_RD_PORTS),
    .IDS_PER_PORT(IDS_PER_PORT)
) u_fsh_axi_rd_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_rd_arvalid),
    .arready(m_axi_rd_arready),
    .araddr (m_axi_rd_araddr),
    .arid   (m_axi_rd_arid),
    .arlen  (m_axi_rd_arlen),
    .arsize (m_axi_rd_arsize),
    .arburst(m_axi_rd_arburst),
    .rvalid (m_axi_rd_rvalid),
    .rready (m_axi_rd_rready),
    .rid    (m_axi_rd_rid),
    .rdata  (m_axi_rd_rdata),
    .rresp  (m_axi_rd_rresp),
    .rlast  (m_axi_rd_rlast)
);
