// Row request issuer checker

module fsh_issue_chk
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         issue_hot_row_ready,
    input logic                                         row_alloc,
    input logic                                         row_hot,
    input logic       [NUM_RD_PORTS-1:0]                rowq_push,
    input logic                                         grad_issue_rd_valid,
    input logic                                         issue_grad_rd_ready,
    input drd_t                                         grad_issue_rd,
    input logic                                         issue_cmd_creq_ready,
    input logic       [             2:0]                issue_idx_creq_ready,
    input logic       [NUM_RD_PORTS-1:0]                m_axi_rd_arvalid,
    input logic       [NUM_RD_PORTS-1:0]                m_axi_rd_arready,
    input logic       [NUM_RD_PORTS-1:0][   ADDR_W-1:0] m_axi_rd_araddr,
    input logic       [NUM_RD_PORTS-1:0][ AXI_ID_W-1:0] m_axi_rd_arid,
    input logic       [NUM_RD_PORTS-1:0][AXI_LEN_W-1:0] m_axi_rd_arlen,
    input logic       [NUM_RD_PORTS-1:0][          2:0] m_axi_rd_arsize,
    input logic       [NUM_RD_PORTS-1:0][          1:0] m_axi_rd_arburst,
    input logic                                         issue_rob_alloc_valid,
    input rob_alloc_t                                   issue_rob_alloc,
    input logic       [NUM_RD_PORTS-1:0]                issue_rob_burst_valid,
    input rob_burst_t [NUM_RD_PORTS-1:0]                issue_rob_burst,
    input logic       [NUM_RD_PORTS-1:0]                rob_issue_id_free_valid,
    input logic       [NUM_RD_PORTS-1:0][  RD_ID_W-1:0] rob_issue_id_free_id
);

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |->
      (m_axi_rd_arvalid == '0) && !issue_hot_row_ready && !issue_cmd_creq_ready &&
      !issue_grad_rd_ready &&
      (issue_idx_creq_ready == '0) && !issue_rob_alloc_valid)
  else $error("fsh_issue_chk: valid or ready set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Track the row IDs in flight
  logic [NUM_RD_PORTS-1:0][IDS_PER_PORT-1:0] id_live_q;
  logic [NUM_RD_PORTS-1:0] ar_fire;
  logic [NUM_RD_PORTS-1:0] ar_row;
  logic [NUM_RD_PORTS-1:0] ar_reissue;

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      ar_fire[p] = m_axi_rd_arvalid[p] && m_axi_rd_arready[p];
      ar_row[p] = !m_axi_rd_arid[p][AXI_ID_W-1];
      ar_reissue[p] = ar_fire[p] && ar_row[p] &&
                      (int'(m_axi_rd_arid[p][RD_ID_W-1:0]) < IDS_PER_PORT) &&
                      id_live_q[p][m_axi_rd_arid[p][RD_ID_W-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_live_q <= '0;
    end else begin
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        for (int i = 0; i < IDS_PER_PORT; i++) begin
          if (ar_fire[p] && ar_row[p] && (m_axi_rd_arid[p][RD_ID_W-1:0] == RD_ID_W'(i))) begin
            id_live_q[p][i] <= 1'b1;
          end else if (rob_issue_id_free_valid[p] && (rob_issue_id_free_id[p] == RD_ID_W'(i))) begin
            id_live_q[p][i] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_port
    a_ar_hold :
    assert property (m_axi_rd_arvalid[p] && !m_axi_rd_arready[p] |=> m_axi_rd_arvalid[p] && $stable(
        m_axi_rd_araddr[p]
    ) && $stable(
        m_axi_rd_arid[p]
    ) && $stable(
        m_axi_rd_arlen[p]
    ))
    else $error("fsh_issue_chk: port %0d address changed while stalled", p);

    a_ar_shape :
    assert property (m_axi_rd_arvalid[p] |->
        (m_axi_rd_arsize[p] == AXI_SIZE_64B) && (m_axi_rd_arburst[p] == AXI_BURST_INCR) &&
        (m_axi_rd_araddr[p][BEAT_OFFSET_W-1:0] == '0))
    else $error("fsh_issue_chk: port %0d burst shape", p);

    a_ar_page :
    assert property (m_axi_rd_arvalid[p] |->
        (int'(m_axi_rd_araddr[p][11:BEAT_OFFSET_W]) + int'(m_axi_rd_arlen[p]) < PAGE_BEATS))
    else $error("fsh_issue_chk: port %0d burst crosses 4 KB", p);

    a_row_burst :
    assert property (m_axi_rd_arvalid[p] && ar_row[p] |->
        (int'(m_axi_rd_arid[p][RD_ID_W-1:0]) < IDS_PER_PORT) &&
        (int'(m_axi_rd_arlen[p]) < ROW_BEATS_MAX))
    else $error("fsh_issue_chk: port %0d row burst ID or length", p);

    a_ctl_port0 :
    assert property (m_axi_rd_arvalid[p] && !ar_row[p] |->
        (p == 0) && (int'(m_axi_rd_arlen[p]) < CTRL_MAX_BEATS))
    else $error("fsh_issue_chk: control read on port %0d or too long", p);

    a_no_live_reissue :
    assert property (!ar_reissue[p])
    else $error("fsh_issue_chk: port %0d reissued live ID %0d", p, m_axi_rd_arid[p]);

    a_free_live :
    assert property (rob_issue_id_free_valid[p] |-> id_live_q[p][rob_issue_id_free_id[p]])
    else $error("fsh_issue_chk: port %0d freed idle ID %0d", p, rob_issue_id_free_id[p]);
  end

  // Row beats the reorder buffer expects, by row-table entry
  logic [ROW_BEATS_W-1:0] entry_beats_q[ROB_ENTRIES];
  logic [ROB_BEAT_W-1:0] entry_beat_q[ROB_ENTRIES];
  logic [ROB_BURSTS_W-1:0] entry_bursts_q[ROB_ENTRIES];
  logic [ROW_BEATS_W-1:0] entry_asked_q[ROB_ENTRIES];
  logic [ROB_BURSTS_W-1:0] entry_sent_q[ROB_ENTRIES];
  logic [ROB_ENTRIES-1:0] entry_hot_q;
  logic [NUM_RD_PORTS-1:0][AXI_LEN_W-1:0] burst_len_q;
  logic [NUM_RD_PORTS-1:0][AXI_ID_W-1:0] burst_id_q;
  logic [NUM_RD_PORTS-1:0][ADDR_W-1:0] burst_addr_q;
  logic [NUM_RD_PORTS-1:0] burst_row;
  logic [NUM_RD_PORTS-1:0] burst_last;
  logic [NUM_RD_PORTS-1:0] burst_fits;

  // Keep the length of every accepted address for its ID-table write
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (ar_fire[p]) begin
        burst_len_q[p]  <= m_axi_rd_arlen[p];
        burst_id_q[p]   <= m_axi_rd_arid[p];
        burst_addr_q[p] <= m_axi_rd_araddr[p];
      end
    end
  end

  // Place each row burst within the beats of its entry. A row split at 4 KB
  // has two bursts, the second starting where the first ended.
  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      rob_burst_t burst;
      logic [ROB_BEAT_W-1:0] start;
      int unsigned stop;

      burst = issue_rob_burst[p];
      start = burst.beat - entry_beat_q[burst.entry];
      stop = int'(start) + int'(burst_len_q[p]) + 1;
      burst_row[p] = issue_rob_burst_valid[p] && !burst.ctl && !burst.direct;
      burst_last[p] = entry_sent_q[burst.entry] + ROB_BURSTS_W'(1) == entry_bursts_q[burst.entry];
      burst_fits[p] = (start == ROB_BEAT_W'(entry_asked_q[burst.entry])) &&
          (entry_sent_q[burst.entry] < entry_bursts_q[burst.entry]) &&
          (burst_last[p] ? (stop == int'(entry_beats_q[burst.entry]))
                         : (stop < int'(entry_beats_q[burst.entry])));
    end
  end

  always_ff @(posedge clk) begin
    if (issue_rob_alloc_valid) begin
      entry_beats_q[issue_rob_alloc.entry] <= issue_rob_alloc.beats;
      entry_beat_q[issue_rob_alloc.entry] <= ROB_BEAT_W'(issue_rob_alloc.beat);
      entry_hot_q[issue_rob_alloc.entry] <= issue_rob_alloc.hot;
      entry_bursts_q[issue_rob_alloc.entry] <= issue_rob_alloc.bursts;
      entry_asked_q[issue_rob_alloc.entry] <= '0;
      entry_sent_q[issue_rob_alloc.entry] <= '0;
    end
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (burst_row[p]) begin
        entry_asked_q[issue_rob_burst[p].entry] <=
            entry_asked_q[issue_rob_burst[p].entry] + ROW_BEATS_W'(burst_len_q[p]) + ROW_BEATS_W'(1);
        entry_sent_q[issue_rob_burst[p].entry] <= entry_sent_q[issue_rob_burst[p].entry] + ROB_BURSTS_W'(1);
      end
    end
  end

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_burst
    a_burst_write :
    assert property (ar_fire[p] |=> issue_rob_burst_valid[p] &&
        ({issue_rob_burst[p].ctl, issue_rob_burst[p].id} == burst_id_q[p]))
    else $error("fsh_issue_chk: port %0d accepted address without its ID-table write", p);

    a_row_burst_beats :
    assert property (burst_row[p] |-> burst_fits[p])
    else
      $error(
          "fsh_issue_chk: port %0d burst of %0d beats at beat %0d of entry %0d, which expects %0d beats in %0d bursts",
          p,
          int'(burst_len_q[p]) + 1,
          issue_rob_burst[p].beat - entry_beat_q[issue_rob_burst[p].entry],
          issue_rob_burst[p].entry,
          entry_beats_q[issue_rob_burst[p].entry],
          entry_bursts_q[issue_rob_burst[p].entry]
      );
  end

  // Hit rows take a row-table entry and nothing else
  a_hot_no_lines :
  assert property (row_alloc && row_hot |-> (rowq_push == '0))
  else $error("fsh_issue_chk: hit row queued for a port");

  a_hot_alloc :
  assert property (issue_rob_alloc_valid && issue_rob_alloc.hot |->
      (issue_rob_alloc.bursts == '0) && (issue_rob_alloc.port == '0) && !issue_rob_alloc.poison)
  else $error("fsh_issue_chk: hit row %0d allocated with bursts, a port or poison",
                issue_rob_alloc.entry);

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_hot
    a_hot_no_burst :
    assert property (burst_row[p] |-> !entry_hot_q[issue_rob_burst[p].entry])
    else $error("fsh_issue_chk: port %0d burst for hit row %0d", p, issue_rob_burst[p].entry);
  end

  // Direct reads: bursts in request order on the named port, split at 4 KB,
  // each landing where the request's beats before it end
  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [GRAD_TAG_W-1:0]  tag;
    logic [ROB_BEAT_W-1:0]  beat;
  } direct_burst_t;

  direct_burst_t direct_q[NUM_RD_PORTS][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_RD_PORTS; p++) direct_q[p].delete();
    end else begin
      if (grad_issue_rd_valid && issue_grad_rd_ready) begin
        int port;
        int start;
        int first;
        direct_burst_t burst;
        port  = (NUM_RD_PORTS == 1) ? 0 : int'(grad_issue_rd.port);
        start = int'(grad_issue_rd.addr[11:BEAT_OFFSET_W]);
        first = (start + int'(grad_issue_rd.beats) > PAGE_BEATS) ? PAGE_BEATS - start :
            int'(grad_issue_rd.beats);
        burst.addr = grad_issue_rd.addr;
        burst.len  = AXI_LEN_W'(first - 1);
        burst.tag  = grad_issue_rd.tag;
        burst.beat = grad_issue_rd.beat;
        direct_q[port].push_back(burst);
        if (first < int'(grad_issue_rd.beats)) begin
          burst.addr = grad_issue_rd.addr + ADDR_W'(first * BEAT_BYTES);
          burst.len  = AXI_LEN_W'(int'(grad_issue_rd.beats) - first - 1);
          burst.beat = grad_issue_rd.beat + ROB_BEAT_W'(first);
          direct_q[port].push_back(burst);
        end
      end
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (issue_rob_burst_valid[p] && issue_rob_burst[p].direct && direct_q[p].size() != 0) begin
          void'(direct_q[p].pop_front());
        end
      end
    end
  end

  a_direct_rd_hold :
  assert property (grad_issue_rd_valid && !issue_grad_rd_ready |=> grad_issue_rd_valid && $stable(
      grad_issue_rd
  ))
  else $error("fsh_issue_chk: direct read changed while refused");

  a_direct_rd_shape :
  assert property (grad_issue_rd_valid |-> grad_issue_rd.beats != '0 &&
      int'(grad_issue_rd.beats) <= GRAD_ROW_BEATS_MAX &&
      grad_issue_rd.addr[BEAT_OFFSET_W-1:0] == '0 &&
      (NUM_RD_PORTS > 1 || grad_issue_rd.port == '0))
  else $error("fsh_issue_chk: direct read of %0d beats at %012h on port %0d",
              grad_issue_rd.beats, grad_issue_rd.addr, grad_issue_rd.port);

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_direct
    a_direct_burst :
    assert property (issue_rob_burst_valid[p] && issue_rob_burst[p].direct |->
        !issue_rob_burst[p].ctl && !issue_rob_burst[p].sb_en && direct_q[p].size() != 0 &&
        burst_addr_q[p] == direct_q[p][0].addr && burst_len_q[p] == direct_q[p][0].len &&
        issue_rob_burst[p].entry == direct_q[p][0].tag &&
        issue_rob_burst[p].beat == direct_q[p][0].beat)
    else
      $error(
          "fsh_issue_chk: port %0d direct burst at %012h of %0d beats landing at tag %0d beat %0d, not the next one asked for",
          p,
          burst_addr_q[p],
          int'(burst_len_q[p]) + 1,
          issue_rob_burst[p].entry,
          issue_rob_burst[p].beat
      );
  end

  // Cover points
  c_issue_direct_split :
  cover property (grad_issue_rd_valid && issue_grad_rd_ready &&
      int'(grad_issue_rd.addr[11:BEAT_OFFSET_W]) + int'(grad_issue_rd.beats) > PAGE_BEATS);

  c_issue_direct_beside_row :
  cover property (grad_issue_rd_valid && issue_grad_rd_ready && row_alloc);

  c_issue_hot :
  cover property (issue_rob_alloc_valid && issue_rob_alloc.hot);

  c_issue_page_split :
  cover property (issue_rob_alloc_valid && issue_rob_alloc.bursts == ROB_BURSTS_W'(2));

endmodule

bind fsh_issue fsh_issue_chk #(
    .NUM_RD_PORTS(NUM_RD_PORTS),
    .IDS_PER_PORT(IDS_PER_PORT)
) u_fsh_issue_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .issue_hot_row_ready    (issue_hot_row_ready),
    .row_alloc              (row_alloc),
    .row_hot                (row_hot),
    .rowq_push              (rowq_push),
    .grad_issue_rd_valid    (grad_issue_rd_valid),
    .issue_grad_rd_ready    (issue_grad_rd_ready),
    .grad_issue_rd          (grad_issue_rd),
    .issue_cmd_creq_ready   (issue_cmd_creq_ready),
    .issue_idx_creq_ready   (issue_idx_creq_ready),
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
    .rob_issue_id_free_valid(rob_issue_id_free_valid),
    .rob_issue_id_free_id   (rob_issue_id_free_id)
);
