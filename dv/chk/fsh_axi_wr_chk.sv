// AXI4 write port checker

module fsh_axi_wr_chk
  import fsh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  awvalid,
    input logic                  awready,
    input logic [    ADDR_W-1:0] awaddr,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp
);

  // Limits of the interface specification
  localparam int LEN_MAX = 15;
  localparam int WAITING_MAX = 32;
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

  // +inject_stray switches off only a_b_expected
  bit allow_stray;

  initial allow_stray = $test$plusargs("inject_stray");

  // Track burst lengths in AW order and W beats of the open burst
  int unsigned aw_lens[$];
  int unsigned w_lens[$];
  int unsigned w_beat;
  int unsigned waiting;
  logic aw_known;
  logic wlast_expected;

  always_comb begin
    aw_known = aw_lens.size() != 0;
    wlast_expected = aw_known && w_beat == aw_lens[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_beat  <= 0;
      waiting <= 0;
    end else begin
      int unsigned next_waiting;
      next_waiting = waiting;

      // Address first, so data of the same edge sees it
      if (awvalid && awready) begin
        next_waiting++;
        if (w_lens.size() != 0) begin
          a_wlast_late :
          assert (w_lens[0] == 32'(awlen))
          else $error("fsh_axi_wr_chk: burst of %0d beats with AWLEN %0d", w_lens[0] + 1, awlen);
          void'(w_lens.pop_front());
        end else begin
          aw_lens.push_back(32'(awlen));
        end
      end

      // Data ahead of its address is matched when the address arrives
      if (wvalid && wready) begin
        if (aw_lens.size() != 0) begin
          a_wlast_beat :
          assert (wlast == (w_beat == aw_lens[0]))
          else
            $error(
                "fsh_axi_wr_chk: WLAST %0d at beat %0d of a %0d-beat burst",
                wlast,
                w_beat,
                aw_lens[0] + 1
            );
          if (wlast) void'(aw_lens.pop_front());
        end else if (wlast) begin
          w_lens.push_back(w_beat);
        end
        w_beat <= wlast ? 0 : w_beat + 1;
      end

      // Count a response only on ID 0 with a write waiting, because the engine drops any other
      if (bvalid && bready && bid == '0 && next_waiting != 0) next_waiting--;
      waiting <= next_waiting;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Quiet in reset, ready outside it
  a_reset_quiet :
  assert property (disable iff (1'b0) edge_seen && !out_of_reset |-> !awvalid && !wvalid && !bready)
  else $error("fsh_axi_wr_chk: AWVALID, WVALID or BREADY high in reset");

  a_bready_high :
  assert property (out_of_reset |-> bready)
  else $error("fsh_axi_wr_chk: BREADY low outside reset");

  // Channels held until taken
  a_aw_hold :
  assert property (awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awid
  ) && $stable(
      awlen
  ) && $stable(
      awsize
  ) && $stable(
      awburst
  ))
  else $error("fsh_axi_wr_chk: AW changed while stalled");

  a_w_hold :
  assert property (wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("fsh_axi_wr_chk: W changed while stalled");

  a_b_hold :
  assert property (bvalid && !bready |=> bvalid && $stable(bid) && $stable(bresp))
  else $error("fsh_axi_wr_chk: B changed while stalled");

  // Burst shape
  a_aw_fixed :
  assert property (awvalid |-> awsize == AXI_SIZE_64B && awburst == AXI_BURST_INCR && awid == '0)
  else $error("fsh_axi_wr_chk: AWSIZE %0d AWBURST %0d AWID %0d", awsize, awburst, awid);

  a_aw_len :
  assert property (awvalid |-> awlen <= LEN_MAX)
  else $error("fsh_axi_wr_chk: write burst of %0d beats", awlen + 1);

  a_aw_aligned :
  assert property (awvalid |-> awaddr[BEAT_OFFSET_W-1:0] == '0)
  else $error("fsh_axi_wr_chk: AWADDR 0x%h not beat aligned", awaddr);

  a_aw_page :
  assert property (awvalid |-> 32'(awaddr[11:BEAT_OFFSET_W]) + 32'(awlen) < PAGE_BEATS)
  else $error("fsh_axi_wr_chk: burst at 0x%h length %0d crosses 4 KB", awaddr, awlen + 1);

  a_w_strobe :
  assert property (wvalid |-> &wstrb)
  else $error("fsh_axi_wr_chk: WSTRB 0x%h not all ones", wstrb);

  a_wlast :
  assert property (wvalid && wready && aw_known |-> wlast == wlast_expected)
  else
    $error(
        "fsh_axi_wr_chk: WLAST %0d at beat %0d of a %0d-beat burst", wlast, w_beat, aw_lens[0] + 1
    );

  // Responses only for bursts waiting, at most 32 of them
  a_waiting_max :
  assert property (waiting <= WAITING_MAX)
  else $error("fsh_axi_wr_chk: %0d writes waiting for B", waiting);

  a_b_expected :
  assert property (!allow_stray && bvalid |-> bid == '0 && waiting != 0)
  else $error("fsh_axi_wr_chk: B response with ID %0d and %0d writes waiting", bid, waiting);

  // Cover points

  // Keep the count of the edge before, which the asynchronous reset does not clear
  int unsigned waiting_before_q;

  always @(posedge clk) waiting_before_q <= waiting;

  c_wr_reset_outstanding :
  cover property (disable iff (1'b0) edge_seen && !rst_n && waiting_before_q != 0);

endmodule

bind fsh_top fsh_axi_wr_chk u_fsh_axi_wr_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_axi_wr_awvalid),
    .awready(m_axi_wr_awready),
    .awaddr (m_axi_wr_awaddr),
    .awid   (m_axi_wr_awid),
    .awlen  (m_axi_wr_awlen),
    .awsize (m_axi_wr_awsize),
    .awburst(m_axi_wr_awburst),
    .wvalid (m_axi_wr_wvalid),
    .wready (m_axi_wr_wready),
    .wdata  (m_axi_wr_wdata),
    .wstrb  (m_axi_wr_wstrb),
    .wlast  (m_axi_wr_wlast),
    .bvalid (m_axi_wr_bvalid),
    .bready (m_axi_wr_bready),
    .bid    (m_axi_wr_bid),
    .bresp  (m_axi_wr_bresp)
);
