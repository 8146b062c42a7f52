// Read ID proof harness

module fml_id_top
  import fsh_pkg::*;
#(
    parameter  int NUM_RD_PORTS = 2,
    parameter  int IDS_PER_PORT = 4,
    parameter  int ROWS_OUT     = 4,
    localparam int P            = NUM_RD_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the index fetch
    input logic                   any_row,
    input logic [           11:4] any_row_addr,
    input logic [ROW_BEATS_W-1:0] any_row_beats,
    input logic                   any_row_poison,

    // Free choices of the gradient unit
    input logic                   any_direct,
    input logic [          11:6] any_direct_addr,
    input logic [ROW_BEATS_W-1:0] any_direct_beats,
    input logic [  RD_PORT_W-1:0] any_direct_port,
    input logic [ GRAD_TAG_W-1:0] any_direct_tag,
    input logic [ ROB_BEAT_W-1:0] any_direct_beat,

    // Free choices of the reorder buffer and the memory
    input logic                                   any_entry_free,
    input logic [P-1:0]                           any_arready,
    input logic [P-1:0]                           any_beat,
    input logic [P-1:0][$clog2(IDS_PER_PORT)-1:0] any_beat_id,
    input logic [P-1:0][                     1:0] any_rresp
);

  localparam int ID_INDEX_W = $clog2(IDS_PER_PORT);
  localparam int COUNT_W = $clog2(ROWS_OUT + 1);

  logic idx_issue_row_valid;
  logic issue_idx_row_ready;
  rowreq_t idx_issue_row;
  logic grad_issue_rd_valid;
  drd_t grad_issue_rd;
  hotreq_t hot_issue_row;
  logic [P-1:0] m_axi_rd_arvalid;
  logic [P-1:0][ADDR_W-1:0] m_axi_rd_araddr;
  logic [P-1:0][AXI_ID_W-1:0] m_axi_rd_arid;
  logic [P-1:0][AXI_LEN_W-1:0] m_axi_rd_arlen;
  logic [P-1:0] m_axi_rd_rvalid;
  logic [P-1:0][AXI_ID_W-1:0] m_axi_rd_rid;
  logic [P-1:0][1:0] m_axi_rd_rresp;
  logic [P-1:0] m_axi_rd_rlast;
  logic issue_rob_alloc_valid;
  rob_alloc_t issue_rob_alloc;
  logic [P-1:0] issue_rob_burst_valid;
  rob_burst_t [P-1:0] issue_rob_burst;
  logic rob_issue_free_valid;
  rob_free_t rob_issue_free;
  logic [P-1:0] rob_issue_id_free_valid;
  logic [P-1:0][RD_ID_W-1:0] rob_issue_id_free_id;

  // Index fetch stand-in: rows of 1 to 17 beats anywhere in a page, at most
  // ROWS_OUT rows between request and entry free
  logic [COUNT_W-1:0] rows_out_q;
  logic row_fire;
  logic entry_free;

  assign row_fire = idx_issue_row_valid && issue_idx_row_ready;
  assign idx_issue_row_valid = rst_n && any_row && rows_out_q != COUNT_W'(ROWS_OUT);

  always_comb begin
    idx_issue_row = '0;
    idx_issue_row.addr[11:4] = any_row_addr;
    idx_issue_row.beats = (any_row_beats == '0 || int'(any_row_beats) > ROW_BEATS_MAX) ?
        ROW_BEATS_W'(1) : any_row_beats;
    idx_issue_row.poison = any_row_poison;
  end

  // Gradient unit stand-in: direct reads of 1 to 16 beats anywhere in a page,
  // on either port, limited only by the issuer's IDs
  assign grad_issue_rd_valid = rst_n && any_direct;

  always_comb begin
    grad_issue_rd = '0;
    grad_issue_rd.port = any_direct_port;
    grad_issue_rd.addr[11:6] = any_direct_addr;
    grad_issue_rd.beats = (any_direct_beats == '0 || int'(any_direct_beats) > GRAD_ROW_BEATS_MAX) ?
        ROW_BEATS_W'(1) : any_direct_beats;
    grad_issue_rd.tag = any_direct_tag;
    grad_issue_rd.beat = any_direct_beat;
  end

  // Every request misses the hot-row cache
  assign hot_issue_row = '{req: idx_issue_row, hit: 1'b0, beat: '0, sb: '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_out_q <= '0;
    end else begin
      rows_out_q <= rows_out_q + COUNT_W'(row_fire) - COUNT_W'(entry_free);
    end
  end

  // Reorder buffer stand-in for entries: free them in allocation order at
  // any time after the allocation, with their port and beats
  rob_free_t alloc_q[ROWS_OUT];
  logic [COUNT_W-1:0] alloc_count_q;

  assign entry_free = rst_n && any_entry_free && alloc_count_q != '0;
  assign rob_issue_free_valid = entry_free;
  assign rob_issue_free = alloc_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q <= '0;
    end else begin
      alloc_count_q <= alloc_count_q + COUNT_W'(issue_rob_alloc_valid) - COUNT_W'(entry_free);
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < ROWS_OUT; slot++) begin
      automatic int from = entry_free ? slot + 1 : slot;
      if (issue_rob_alloc_valid && from == int'(alloc_count_q)) begin
        alloc_q[slot] <= '{
            data: !issue_rob_alloc.poison,
            port: issue_rob_alloc.port,
            beats: issue_rob_alloc.beats
        };
      end else if (entry_free && slot + 1 < ROWS_OUT) begin
        alloc_q[slot] <= alloc_q[slot+1];
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fsh_issue #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hot_issue_row_valid    (idx_issue_row_valid),
      .issue_hot_row_ready    (issue_idx_row_ready),
      .hot_issue_row          (hot_issue_row),
      .grad_issue_rd_valid    (grad_issue_rd_valid),
      .issue_grad_rd_ready    (),
      .grad_issue_rd          (grad_issue_rd),
      .cmd_issue_creq_valid   (1'b0),
      .issue_cmd_creq_ready   (),
      .cmd_issue_creq         ('0),
      .idx_issue_creq_valid   ('0),
      .issue_idx_creq_ready   (),
      .idx_issue_creq         ('{default: '0}),
      .m_axi_rd_arvalid       (m_axi_rd_arvalid),
      .m_axi_rd_arready       (any_arready),
      .m_axi_rd_araddr        (m_axi_rd_araddr),
      .m_axi_rd_arid          (m_axi_rd_arid),
      .m_axi_rd_arlen         (m_axi_rd_arlen),
      .m_axi_rd_arsize        (),
      .m_axi_rd_arburst       (),
      .issue_rob_alloc_valid  (issue_rob_alloc_valid),
      .issue_rob_alloc        (issue_rob_alloc),
      .issue_rob_burst_valid  (issue_rob_burst_valid),
      .issue_rob_burst        (issue_rob_burst),
      .rob_issue_free_valid   (rob_issue_free_valid),
      .rob_issue_free         (rob_issue_free),
      .rob_issue_id_free_valid(rob_issue_id_free_valid),
      .rob_issue_id_free_id   (rob_issue_id_free_id)
  );

  // Read-data ports of the reorder buffer, which return the IDs
  for (genvar port = 0; port < P; port++) begin : g_port
    fsh_rob_rport #(
        .PORT        (port),
        .IDS_PER_PORT(IDS_PER_PORT)
    ) u_rport (
        .clk          (clk),
        .rst_n        (rst_n),
        .rvalid       (m_axi_rd_rvalid[port]),
        .rid          (m_axi_rd_rid[port]),
        .rdata        ('0),
        .rresp        (m_axi_rd_rresp[port]),
        .rlast        (m_axi_rd_rlast[port]),
        .burst_valid  (issue_rob_burst_valid[port]),
        .burst        (issue_rob_burst[port]),
        .id_free_valid(rob_issue_id_free_valid[port]),
        .id_free_id   (rob_issue_id_free_id[port]),
        .ctl_valid    (),
        .ctl_resp     (),
        .stray        (),
        .beat_valid   (),
        .beat_entry   (),
        .beat_err     (),
        .beat_last    (),
        .direct_valid (),
        .direct_beat  (),
        .bank_rd_en   ('0),
        .bank_rd_addr ('0),
        .bank_rd_data (),
        .sb_rd_en     (1'b0),
        .sb_rd_addr   ('0),
        .sb_rd_data   ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // Memory: any live burst sends its next beat, bursts of different IDs
  // interleave and end in any order
  fml_rd_mem #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .any_beat        (any_beat),
      .any_beat_id     (any_beat_id),
      .any_rresp       (any_rresp),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(any_arready),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .m_axi_rd_rresp  (m_axi_rd_rresp),
      .m_axi_rd_rlast  (m_axi_rd_rlast)
  );

  fml_id_chk #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(any_arready),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .m_axi_rd_rlast  (m_axi_rd_rlast)
  );

  // Invariants that make the induction close. Each ID of a port is in
  // exactly one place between its pick and its free, and the credits count
  // the rest.
  localparam int BEAT_ADDR_W = ADDR_W - BEAT_OFFSET_W;
  localparam int QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    rob_burst_t           burst;
  } issue_ar_t_view;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [ROW_BEATS_W-1:0] beats;
    logic [ROW_BEATS_W-1:0] first_beats;
    logic                   split;
    logic [ROB_ENTRY_W-1:0] entry;
    logic [ROB_BEAT_W-1:0]  beat;
    logic                   sb_en;
    logic [ROW_BEATS_W-1:0] sb_beat;
    logic [2:0]             sb_word;
    logic                   direct;
  } queued_t;

  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  function automatic logic row_ok(hotreq_t row);
    return row.req.beats != '0 && int'(row.req.beats) <= ROW_BEATS_MAX && !row.hit;
  endfunction

  function automatic logic queued_ok(queued_t row);
    return row.beats != '0 && int'(row.beats) <= ROW_BEATS_MAX && row.first_beats != '0 &&
        row.first_beats <= row.beats && row.split == (row.first_beats < row.beats) &&
        int'(row.beat_addr[PAGE_BEAT_W-1:0]) + int'(row.first_beats) <= PAGE_BEATS &&
        (!row.split || int'(row.beat_addr[PAGE_BEAT_W-1:0]) + int'(row.first_beats) == PAGE_BEATS);
  endfunction

  function automatic logic direct_ok(drd_t direct);
    return direct.beats != '0 && int'(direct.beats) <= GRAD_ROW_BEATS_MAX;
  endfunction

  logic u_row_skid_ok;
  logic u_direct_skid_ok;
  logic ctl_idle;

  always_comb begin
    if (rst_n) begin
      assert (u_row_skid_ok);
      assert (u_direct_skid_ok);
      assert (ctl_idle);
    end
  end

  assign u_direct_skid_ok = (!u_issue.u_direct_skid.skid_out_valid_q || direct_ok(
      u_issue.u_direct_skid.skid_out_data_q
  )) && (!u_issue.u_direct_skid.skid_hold_valid_q || (direct_ok(
      u_issue.u_direct_skid.skid_hold_data_q
  ) && u_issue.u_direct_skid.skid_out_valid_q)) &&
      (!settled_q ||
       u_issue.u_direct_skid.skid_in_ready_q == !u_issue.u_direct_skid.skid_hold_valid_q);

  assign u_row_skid_ok = (!u_issue.u_row_skid.skid_out_valid_q || row_ok(
      u_issue.u_row_skid.skid_out_data_q
  )) && (!u_issue.u_row_skid.skid_hold_valid_q || (row_ok(
      u_issue.u_row_skid.skid_hold_data_q
  ) && u_issue.u_row_skid.skid_out_valid_q)) &&
      (!settled_q || u_issue.u_row_skid.skid_in_ready_q == !u_issue.u_row_skid.skid_hold_valid_q);

  always_comb begin
    ctl_idle = !u_issue.g_ctl_in[0].u_ctl_skid.skid_out_valid_q &&
               !u_issue.g_ctl_in[0].u_ctl_skid.skid_hold_valid_q;
    ctl_idle &= !u_issue.g_ctl_in[1].u_ctl_skid.skid_out_valid_q &&
                !u_issue.g_ctl_in[1].u_ctl_skid.skid_hold_valid_q &&
                !u_issue.g_ctl_in[2].u_ctl_skid.skid_out_valid_q &&
                !u_issue.g_ctl_in[2].u_ctl_skid.skid_hold_valid_q &&
                !u_issue.g_ctl_in[3].u_ctl_skid.skid_out_valid_q &&
                !u_issue.g_ctl_in[3].u_ctl_skid.skid_hold_valid_q;
  end

  for (genvar port = 0; port < P; port++) begin : g_lemma
    logic [IDS_PER_PORT-1:0] busy;
    logic [IDS_PER_PORT-1:0] live;
    logic [IDS_PER_PORT-1:0] in_ar;
    logic [IDS_PER_PORT-1:0] in_last;
    logic [IDS_PER_PORT-1:0] in_free;
    logic [IDS_PER_PORT-1:0] table_live;
    logic [IDS_PER_PORT-1:0] burst_pending;
    logic [$clog2(QUEUE_DEPTH+1)-1:0] level;
    logic rd_ptr;
    queued_t queued[QUEUE_DEPTH];
    int reserved;
    int busy_count;
    issue_ar_t_view ar;

    assign busy = u_issue.g_port[port].id_busy_q;
    assign table_live = g_port[port].u_rport.id_live_q;
    assign level = u_issue.g_port[port].u_row_queue.fifo_level_q;
    assign rd_ptr = u_issue.g_port[port].u_row_queue.fifo_rd_ptr_q;
    assign ar = u_issue.g_port[port].ar_out;

    always_comb begin
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        queued[slot] = u_issue.g_port[port].u_row_queue.fifo_mem_q[rd_ptr^1'(slot)];
      end
      reserved = 0;
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (slot < int'(level)) reserved += queued[slot].split ? 2 : 1;
      end
      if (u_issue.g_port[port].second_q) reserved -= 1;
      busy_count = 0;
      for (int id = 0; id < IDS_PER_PORT; id++) begin
        live[id] = u_chk.live_q[port][id];
        in_ar[id] = u_issue.g_port[port].ar_valid_q && int'(ar.burst.id) == id;
        in_last[id] = g_port[port].u_rport.r1_valid_q && !g_port[port].u_rport.r1_id_q[AXI_ID_W-1] &&
            g_port[port].u_rport.r1_last_q && int'(g_port[port].u_rport.r1_id_q[RD_ID_W-1:0]) == id;
        in_free[id] = g_port[port].u_rport.id_free_valid_q &&
            int'(g_port[port].u_rport.id_free_id_q) == id;
        burst_pending[id] = u_issue.g_port[port].issue_rob_burst_valid_q &&
            int'(u_issue.g_port[port].issue_rob_burst_q.id) == id;
        busy_count += int'(busy[id]);
      end
    end

    always_comb begin
      if (rst_n) begin
        // Memory and checker agree on live bursts
        assert (u_mem.live_q[port] == live && (u_chk.live_q[port] >> IDS_PER_PORT) == '0);
        for (int id = 0; id < IDS_PER_PORT; id++) begin
          if (live[id]) assert (int'(u_mem.left_q[port][id]) < ROW_BEATS_MAX);
        end

        // Address register
        if (u_issue.g_port[port].ar_valid_q) begin
          assert (!ar.burst.ctl && int'(ar.burst.id) < IDS_PER_PORT &&
                  int'(ar.len) < ROW_BEATS_MAX &&
                  int'(ar.addr[11:BEAT_OFFSET_W]) + int'(ar.len) < PAGE_BEATS);
        end
        if (u_issue.g_port[port].issue_rob_burst_valid_q) begin
          assert (!u_issue.g_port[port].issue_rob_burst_q.ctl &&
                  int'(u_issue.g_port[port].issue_rob_burst_q.id) < IDS_PER_PORT &&
                  live[u_issue.g_port[port].issue_rob_burst_q.id[$clog2(IDS_PER_PORT)-1:0]]);
        end

        // Every busy ID is in one place
        for (int id = 0; id < IDS_PER_PORT; id++) begin
          assert (busy[id] == (in_ar[id] || live[id] || in_last[id] || in_free[id]) &&
                  int'(in_ar[id]) + int'(live[id]) + int'(in_last[id]) + int'(in_free[id]) <= 1);
          assert (table_live[id] == ((live[id] && !burst_pending[id]) || in_last[id]));
        end
        if (g_port[port].u_rport.r1_valid_q) begin
          assert (!g_port[port].u_rport.r1_id_q[AXI_ID_W-1] &&
                  int'(g_port[port].u_rport.r1_id_q[RD_ID_W-1:0]) < IDS_PER_PORT &&
                  table_live[g_port[port].u_rport.r1_id_q[$clog2(IDS_PER_PORT)-1:0]]);
        end
        if (g_port[port].u_rport.id_free_valid_q) begin
          assert (int'(g_port[port].u_rport.id_free_id_q) < IDS_PER_PORT);
        end

        // Credits
        assert (int'(u_issue.id_credit_q[port]) == IDS_PER_PORT - busy_count - reserved);

        // Row queue
        assert (int'(level) <= QUEUE_DEPTH &&
                u_issue.g_port[port].u_row_queue.fifo_wr_ptr_q == (rd_ptr ^ level[0]) &&
                u_issue.g_port[port].u_row_queue.fifo_push_ready_q ==
                (settled_q && int'(level) != QUEUE_DEPTH) &&
                u_issue.g_port[port].u_row_queue.fifo_pop_valid_q == (level != '0));
        for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
          if (slot < int'(level)) assert (queued_ok(queued[slot]));
        end
        if (u_issue.g_port[port].second_q) assert (level != '0 && queued[0].split);
      end
    end
  end

  fml_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
