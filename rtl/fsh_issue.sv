// Row request issuer

module fsh_issue
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT
) (
    input logic clk,
    input logic rst_n,

    // Looked-up row requests
    input  logic    hot_issue_row_valid,
    output logic    issue_hot_row_ready,
    input  hotreq_t hot_issue_row,

    // Direct reads of the gradient unit
    input  logic grad_issue_rd_valid,
    output logic issue_grad_rd_ready,
    input  drd_t grad_issue_rd,

    // Control reads
    input  logic        cmd_issue_creq_valid,
    output logic        issue_cmd_creq_ready,
    input  creq_t       cmd_issue_creq,
    input  logic  [2:0] idx_issue_creq_valid,
    output logic  [2:0] issue_idx_creq_ready,
    input  creq_t       idx_issue_creq      [3],

    // Accepted command processor reads
    output logic                  issue_cmd_ar_valid,
    output logic [CTRL_TAG_W-1:0] issue_cmd_ar_tag,

    // Read address channels
    output logic [NUM_RD_PORTS-1:0]                m_axi_rd_arvalid,
    input  logic [NUM_RD_PORTS-1:0]                m_axi_rd_arready,
    output logic [NUM_RD_PORTS-1:0][   ADDR_W-1:0] m_axi_rd_araddr,
    output logic [NUM_RD_PORTS-1:0][ AXI_ID_W-1:0] m_axi_rd_arid,
    output logic [NUM_RD_PORTS-1:0][AXI_LEN_W-1:0] m_axi_rd_arlen,
    output logic [NUM_RD_PORTS-1:0][          2:0] m_axi_rd_arsize,
    output logic [NUM_RD_PORTS-1:0][          1:0] m_axi_rd_arburst,

    // Reorder buffer
    output logic                                       issue_rob_alloc_valid,
    output rob_alloc_t                                 issue_rob_alloc,
    output logic       [NUM_RD_PORTS-1:0]              issue_rob_burst_valid,
    output rob_burst_t [NUM_RD_PORTS-1:0]              issue_rob_burst,
    input  logic                                       rob_issue_free_valid,
    input  rob_free_t                                  rob_issue_free,
    input  logic       [NUM_RD_PORTS-1:0]              rob_issue_id_free_valid,
    input  logic       [NUM_RD_PORTS-1:0][RD_ID_W-1:0] rob_issue_id_free_id
);

  localparam int ENTRY_CREDIT_W = $clog2(ROB_ENTRIES + 1);
  localparam int DATA_CREDIT_W = $clog2(ROB_PORT_BEATS + 1);
  localparam int ID_CREDIT_W = $clog2(IDS_PER_PORT + 1);
  localparam int ID_INDEX_W = (IDS_PER_PORT > 1) ? $clog2(IDS_PER_PORT) : 1;
  localparam int BEAT_ADDR_W = ADDR_W - BEAT_OFFSET_W;
  localparam int PAGE_END_W = PAGE_BEAT_W + 1;
  localparam int ROW_QUEUE_DEPTH = 2;
  localparam int CTL_PORTS = 4;

  localparam logic [ENTRY_CREDIT_W-1:0] ENTRY_CREDIT_FULL = ENTRY_CREDIT_W'(ROB_ENTRIES);
  localparam logic [DATA_CREDIT_W-1:0] DATA_CREDIT_FULL = DATA_CREDIT_W'(ROB_PORT_BEATS);
  localparam logic [ID_CREDIT_W-1:0] ID_CREDIT_FULL = ID_CREDIT_W'(IDS_PER_PORT);

  // Row waiting for its bursts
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
  } issue_row_t;

  // Read address with its ID-table write
  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    rob_burst_t           burst;
  } issue_ar_t;

  // Lowest clear bit of a mask
  function automatic logic [ID_INDEX_W-1:0] lowest_clear(logic [IDS_PER_PORT-1:0] mask);
    lowest_clear = '0;
    for (int i = IDS_PER_PORT - 1; i >= 0; i--) begin
      if (!mask[i]) begin
        lowest_clear = ID_INDEX_W'(i);
      end
    end
  endfunction

  // Row request input

  logic    row_valid;
  logic    row_take;
  hotreq_t row_in;
  // The lookup fields of the request were used by the cache
  /* verilator lint_off UNUSEDSIGNAL */
  rowreq_t row_req;
  /* verilator lint_on UNUSEDSIGNAL */

  fsh_skid #(
      .WIDTH($bits(hotreq_t))
  ) u_row_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hot_issue_row_valid),
      .in_ready (issue_hot_row_ready),
      .in_data  (hot_issue_row),
      .out_valid(row_valid),
      .out_ready(row_take),
      .out_data (row_in)
  );

  assign row_req = row_in.req;

  // Reservation

  logic [ENTRY_CREDIT_W-1:0] entry_credit_q;
  logic [ENTRY_CREDIT_W-1:0] entry_credit_d;
  logic [ROB_ENTRY_W-1:0] entry_ptr_q;
  logic [NUM_RD_PORTS-1:0][DATA_CREDIT_W-1:0] data_credit_q;
  logic [NUM_RD_PORTS-1:0][DATA_CREDIT_W-1:0] data_credit_d;
  logic [NUM_RD_PORTS-1:0][ID_CREDIT_W-1:0] id_credit_q;
  logic [NUM_RD_PORTS-1:0][ID_CREDIT_W-1:0] id_credit_d;
  logic [NUM_RD_PORTS-1:0][ROB_BEAT_W-1:0] beat_ptr_q;
  logic port_tie_q;

  logic [PAGE_BEAT_W-1:0] row_page_beat;
  logic [PAGE_END_W-1:0] row_page_end;
  logic row_split;
  logic [ROW_BEATS_W-1:0] row_first_beats;
  logic [ID_CREDIT_W-1:0] row_ids;
  logic [NUM_RD_PORTS-1:0] port_fit;
  logic [NUM_RD_PORTS-1:0] port_fit_row;
  logic [NUM_RD_PORTS-1:0] rowq_push_ready;
  logic [NUM_RD_PORTS-1:0] rowq_push;
  logic [NUM_RD_PORTS-1:0] direct_push;
  issue_row_t rowq_in[NUM_RD_PORTS];
  logic [RD_PORT_W-1:0] port_sel;
  logic port_any;
  logic row_alloc;
  logic row_data;
  logic row_hot;
  issue_row_t row_queued;

  // Split at the 4 KB page
  assign row_page_beat = row_req.addr[11:BEAT_OFFSET_W];
  assign row_page_end = PAGE_END_W'(row_page_beat) + PAGE_END_W'(row_req.beats);
  assign row_split = row_page_end > PAGE_END_W'(PAGE_BEATS);
  assign row_first_beats = row_split ? ROW_BEATS_W'(PAGE_END_W'(PAGE_BEATS) - PAGE_END_W'(row_page_beat))
                                     : row_req.beats;
  assign row_ids = row_split ? ID_CREDIT_W'(2) : ID_CREDIT_W'(1);

  // Ports with room for the row
  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      port_fit[p] = (data_credit_q[p] >= DATA_CREDIT_W'(row_req.beats)) &&
                    (id_credit_q[p] >= row_ids) && rowq_push_ready[p];
    end
  end

  // Leave a port to a direct read queued in the same cycle
  assign port_fit_row = port_fit & ~direct_push;

  // Pick the port with the most free data-store space
  if (NUM_RD_PORTS == 1) begin : g_one_port
    assign port_sel = '0;
  end else begin : g_two_ports
    logic port1_more;
    assign port1_more = (data_credit_q[1] > data_credit_q[0]) ||
                        ((data_credit_q[1] == data_credit_q[0]) && port_tie_q);
    assign port_sel = (port_fit_row[1] && (!port_fit_row[0] || port1_more)) ? 1'b1 : 1'b0;
  end
  assign port_any = |port_fit_row;

  // A hit needs a row-table entry only, like a poisoned request
  assign row_hot = row_in.hit && !row_req.poison;
  assign row_data = row_valid && !row_req.poison && !row_hot;
  assign row_alloc = row_valid && (entry_credit_q != '0) && (row_req.poison || row_hot || port_any);
  assign row_take = row_alloc;

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      rowq_push[p] = row_alloc && row_data && (int'(port_sel) == p);
    end
  end

  assign row_queued = '{
          beat_addr: row_req.addr[ADDR_W-1:BEAT_OFFSET_W],
          beats: row_req.beats,
          first_beats: row_first_beats,
          split: row_split,
          entry: entry_ptr_q,
          beat: beat_ptr_q[port_sel],
          sb_en: row_req.sb_en,
          sb_beat: row_req.sb_beat,
          sb_word: row_req.sb_word,
          direct: 1'b0
      };

  // Direct reads

  logic direct_valid;
  logic direct_take;
  drd_t direct_req;
  logic [RD_PORT_W-1:0] direct_port;
  logic [PAGE_BEAT_W-1:0] direct_page_beat;
  logic [PAGE_END_W-1:0] direct_page_end;
  logic direct_split;
  logic [ROW_BEATS_W-1:0] direct_first_beats;
  logic [ID_CREDIT_W-1:0] direct_ids;
  logic direct_fit;
  logic direct_row_waits;
  logic row_turn_q;
  issue_row_t direct_queued;

  fsh_skid #(
      .WIDTH($bits(drd_t))
  ) u_direct_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grad_issue_rd_valid),
      .in_ready (issue_grad_rd_ready),
      .in_data  (grad_issue_rd),
      .out_valid(direct_valid),
      .out_ready(direct_take),
      .out_data (direct_req)
  );

  assign direct_port = (NUM_RD_PORTS == 1) ? '0 : direct_req.port;

  // Split at the 4 KB page as for a row
  assign direct_page_beat = direct_req.addr[11:BEAT_OFFSET_W];
  assign direct_page_end = PAGE_END_W'(direct_page_beat) + PAGE_END_W'(direct_req.beats);
  assign direct_split = direct_page_end > PAGE_END_W'(PAGE_BEATS);
  assign direct_first_beats = direct_split ?
      ROW_BEATS_W'(PAGE_END_W'(PAGE_BEATS) - PAGE_END_W'(direct_page_beat)) : direct_req.beats;
  assign direct_ids = direct_split ? ID_CREDIT_W'(2) : ID_CREDIT_W'(1);

  // A direct read needs IDs and queue room on its port, and no lines
  assign direct_fit = (id_credit_q[direct_port] >= direct_ids) && rowq_push_ready[direct_port];

  // Give the port to a waiting row every other time the two meet
  assign direct_row_waits = row_turn_q && row_data && (entry_credit_q != '0) &&
      port_fit[direct_port];
  assign direct_take = direct_valid && direct_fit && !direct_row_waits;

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      direct_push[p] = direct_take && (int'(direct_port) == p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_turn_q <= 1'b0;
    end else if (row_alloc) begin
      row_turn_q <= 1'b0;
    end else if (direct_take && row_data) begin
      row_turn_q <= 1'b1;
    end
  end

  assign direct_queued = '{
          beat_addr: direct_req.addr[ADDR_W-1:BEAT_OFFSET_W],
          beats: direct_req.beats,
          first_beats: direct_first_beats,
          split: direct_split,
          entry: direct_req.tag,
          beat: direct_req.beat,
          sb_en: 1'b0,
          sb_beat: '0,
          sb_word: '0,
          direct: 1'b1
      };

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      rowq_in[p] = direct_push[p] ? direct_queued : row_queued;
    end
  end

  // Credits
  always_comb begin
    entry_credit_d = entry_credit_q;
    if (row_alloc) begin
      entry_credit_d = entry_credit_d - ENTRY_CREDIT_W'(1);
    end
    if (rob_issue_free_valid) begin
      entry_credit_d = entry_credit_d + ENTRY_CREDIT_W'(1);
    end
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      data_credit_d[p] = data_credit_q[p];
      id_credit_d[p]   = id_credit_q[p];
      if (rowq_push[p]) begin
        data_credit_d[p] = data_credit_d[p] - DATA_CREDIT_W'(row_req.beats);
        id_credit_d[p]   = id_credit_d[p] - row_ids;
      end
      if (direct_push[p]) begin
        id_credit_d[p] = id_credit_d[p] - direct_ids;
      end
      if (rob_issue_free_valid && rob_issue_free.data && (int'(rob_issue_free.port) == p)) begin
        data_credit_d[p] = data_credit_d[p] + DATA_CREDIT_W'(rob_issue_free.beats);
      end
      if (rob_issue_id_free_valid[p]) begin
        id_credit_d[p] = id_credit_d[p] + ID_CREDIT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_credit_q <= ENTRY_CREDIT_FULL;
      entry_ptr_q    <= '0;
      port_tie_q     <= 1'b0;
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        data_credit_q[p] <= DATA_CREDIT_FULL;
        id_credit_q[p]   <= ID_CREDIT_FULL;
        beat_ptr_q[p]    <= '0;
      end
    end else begin
      entry_credit_q <= entry_credit_d;
      data_credit_q  <= data_credit_d;
      id_credit_q    <= id_credit_d;
      if (row_alloc) begin
        entry_ptr_q <= entry_ptr_q + ROB_ENTRY_W'(1);
      end
      if (row_alloc && row_data) begin
        beat_ptr_q[port_sel] <= beat_ptr_q[port_sel] + ROB_BEAT_W'(row_req.beats);
        port_tie_q           <= ~port_tie_q;
      end
    end
  end

  // Allocation message to the row table
  logic issue_rob_alloc_valid_q;
  rob_alloc_t issue_rob_alloc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_rob_alloc_valid_q <= 1'b0;
    end else begin
      issue_rob_alloc_valid_q <= row_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (row_alloc) begin
      issue_rob_alloc_q <= '{
          entry: entry_ptr_q,
          port: row_data ? port_sel : '0,
          hot: row_hot,
          beat: row_hot ? ROB_FIRST_BEAT_W'(row_in.beat) : ROB_FIRST_BEAT_W'(beat_ptr_q[port_sel]),
          beats: (row_data || row_hot) ? row_req.beats : '0,
          gran: row_req.addr[BEAT_OFFSET_W-1:BEAT_OFFSET_W-REL_GRAN_W],
          bursts: row_data ? (row_split ? ROB_BURSTS_W'(2) : ROB_BURSTS_W'(1)) : '0,
          poison: row_req.poison,
          err: row_req.err,
          weight: row_req.weight,
          sb: row_hot ? row_in.sb : '0
      };
    end
  end

  assign issue_rob_alloc_valid = issue_rob_alloc_valid_q;
  assign issue_rob_alloc       = issue_rob_alloc_q;

  // Control read inputs

  logic [CTL_PORTS-1:0] ctl_in_valid;
  logic [CTL_PORTS-1:0] ctl_in_ready;
  creq_t ctl_in_req[CTL_PORTS];
  logic [CTL_PORTS-1:0] ctl_valid;
  logic [CTL_PORTS-1:0] ctl_take;
  creq_t ctl_req[CTL_PORTS];

  assign ctl_in_valid = {idx_issue_creq_valid, cmd_issue_creq_valid};
  assign ctl_in_req[0] = cmd_issue_creq;
  assign ctl_in_req[1] = idx_issue_creq[0];
  assign ctl_in_req[2] = idx_issue_creq[1];
  assign ctl_in_req[3] = idx_issue_creq[2];
  assign issue_cmd_creq_ready = ctl_in_ready[0];
  assign issue_idx_creq_ready = ctl_in_ready[CTL_PORTS-1:1];

  for (genvar k = 0; k < CTL_PORTS; k++) begin : g_ctl_in
    fsh_skid #(
        .WIDTH($bits(creq_t))
    ) u_ctl_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ctl_in_valid[k]),
        .in_ready (ctl_in_ready[k]),
        .in_data  (ctl_in_req[k]),
        .out_valid(ctl_valid[k]),
        .out_ready(ctl_take[k]),
        .out_data (ctl_req[k])
    );
  end

  // Read address ports

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_port
    logic rowq_valid;
    logic rowq_pop;
    issue_row_t rowq_head;
    // The row queue is paced by its ready alone
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(ROW_QUEUE_DEPTH+1)-1:0] rowq_level;
    /* verilator lint_on UNUSEDSIGNAL */
    logic second_q;
    logic [IDS_PER_PORT-1:0] id_busy_q;
    logic [ID_INDEX_W-1:0] id_pick;
    logic sb_in_first;
    logic burst_last;
    issue_ar_t row_ar;
    issue_ar_t ar_in;
    issue_ar_t ar_out;
    logic ar_in_valid;
    logic ar_in_ready;
    logic ar_load;
    logic ar_pick_ctl;
    logic row_load;
    logic ar_fire;
    logic issue_rob_burst_valid_q;
    rob_burst_t issue_rob_burst_q;

    fsh_fifo #(
        .WIDTH($bits(issue_row_t)),
        .DEPTH(ROW_QUEUE_DEPTH)
    ) u_row_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rowq_push[p] || direct_push[p]),
        .push_ready(rowq_push_ready[p]),
        .push_data (rowq_in[p]),
        .pop_valid (rowq_valid),
        .pop_ready (rowq_pop),
        .pop_data  (rowq_head),
        .level     (rowq_level)
    );

    // Build the next burst of the head row
    assign id_pick = lowest_clear(id_busy_q);
    assign sb_in_first = rowq_head.sb_en && (rowq_head.sb_beat < rowq_head.first_beats);
    assign burst_last = !rowq_head.split || second_q;

    always_comb begin
      row_ar = '0;
      row_ar.burst.ctl = 1'b0;
      row_ar.burst.direct = rowq_head.direct;
      row_ar.burst.id = RD_ID_W'(id_pick);
      row_ar.burst.entry = rowq_head.entry;
      row_ar.burst.sb_word = rowq_head.sb_word;
      if (second_q) begin
        row_ar.addr = {
          rowq_head.beat_addr + BEAT_ADDR_W'(rowq_head.first_beats), BEAT_OFFSET_W'(0)
        };
        row_ar.len = AXI_LEN_W'(ROW_BEATS_W'(rowq_head.beats - rowq_head.first_beats - ROW_BEATS_W'(1)));
        row_ar.burst.beat = rowq_head.beat + ROB_BEAT_W'(rowq_head.first_beats);
        row_ar.burst.sb_en = rowq_head.sb_en && !sb_in_first;
        row_ar.burst.sb_count = rowq_head.sb_beat - rowq_head.first_beats;
      end else begin
        row_ar.addr = {rowq_head.beat_addr, BEAT_OFFSET_W'(0)};
        row_ar.len = AXI_LEN_W'(rowq_head.first_beats - ROW_BEATS_W'(1));
        row_ar.burst.beat = rowq_head.beat;
        row_ar.burst.sb_en = sb_in_first;
        row_ar.burst.sb_count = rowq_head.sb_beat;
      end
    end

    if (p == 0) begin : g_ctl
      logic [CTL_PORTS-1:0] ctl_grant;
      logic [1:0] ctl_grant_index;
      logic ctl_any;
      logic ctl_turn_q;
      issue_ar_t ctl_ar;
      logic issue_cmd_ar_valid_q;
      logic [CTRL_TAG_W-1:0] issue_cmd_ar_tag_q;

      // Alternate port 0 between rows and control reads when both wait
      assign ctl_any = |ctl_valid;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctl_turn_q <= 1'b0;
        end else if (ar_load) begin
          ctl_turn_q <= !ar_pick_ctl;
        end
      end

      fsh_rr_arb #(
          .N(CTL_PORTS)
      ) u_ctl_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (ctl_valid),
          .advance    (ar_load && ar_pick_ctl),
          .grant      (ctl_grant),
          .grant_index(ctl_grant_index)
      );

      always_comb begin
        ctl_ar = '0;
        ctl_ar.addr = ctl_req[ctl_grant_index].addr;
        ctl_ar.len = ctl_req[ctl_grant_index].len;
        ctl_ar.burst.ctl = 1'b1;
        ctl_ar.burst.id = {ctl_grant_index, ctl_req[ctl_grant_index].tag};
      end

      assign ar_pick_ctl = ctl_any && (!rowq_valid || ctl_turn_q);
      assign ar_in_valid = ctl_any || rowq_valid;
      assign ar_in = ar_pick_ctl ? ctl_ar : row_ar;
      assign ctl_take = (ar_load && ar_pick_ctl) ? ctl_grant : '0;

      // Report a command processor read the cycle after its address is accepted
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          issue_cmd_ar_valid_q <= 1'b0;
        end else begin
          issue_cmd_ar_valid_q <= ar_fire && ar_out.burst.ctl &&
              (ar_out.burst.id[CTRL_TAG_W+:CTRL_REQ_W] == CREQ_CMD);
        end
      end

      always_ff @(posedge clk) begin
        if (ar_fire) begin
          issue_cmd_ar_tag_q <= ar_out.burst.id[CTRL_TAG_W-1:0];
        end
      end

      assign issue_cmd_ar_valid = issue_cmd_ar_valid_q;
      assign issue_cmd_ar_tag   = issue_cmd_ar_tag_q;
    end else begin : g_rows
      assign ar_pick_ctl = 1'b0;
      assign ar_in_valid = rowq_valid;
      assign ar_in = row_ar;
    end

    assign ar_load  = ar_in_valid && ar_in_ready;
    assign row_load = ar_load && !ar_pick_ctl;
    assign rowq_pop = row_load && burst_last;

    // Burst sequencing and ID ownership
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_q  <= 1'b0;
        id_busy_q <= '0;
      end else begin
        if (row_load) begin
          second_q <= !burst_last;
        end
        for (int i = 0; i < IDS_PER_PORT; i++) begin
          if (row_load && (id_pick == ID_INDEX_W'(i))) begin
            id_busy_q[i] <= 1'b1;
          end
          if (rob_issue_id_free_valid[p] && (rob_issue_id_free_id[p] == RD_ID_W'(i))) begin
            id_busy_q[i] <= 1'b0;
          end
        end
      end
    end

    // Address register, reloaded when empty or accepted
    logic ar_valid_q;

    assign ar_in_ready = !ar_valid_q || m_axi_rd_arready[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ar_valid_q <= 1'b0;
      end else if (ar_in_ready) begin
        ar_valid_q <= ar_in_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (ar_load) begin
        ar_out <= ar_in;
      end
    end

    assign m_axi_rd_arvalid[p] = ar_valid_q;
    assign m_axi_rd_araddr[p]  = ar_out.addr;
    assign m_axi_rd_arid[p]    = {ar_out.burst.ctl, ar_out.burst.id};
    assign m_axi_rd_arlen[p]   = ar_out.len;
    assign m_axi_rd_arsize[p]  = AXI_SIZE_64B;
    assign m_axi_rd_arburst[p] = AXI_BURST_INCR;

    // ID-table write once the address is accepted
    assign ar_fire = m_axi_rd_arvalid[p] && m_axi_rd_arready[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_rob_burst_valid_q <= 1'b0;
      end else begin
        issue_rob_burst_valid_q <= ar_fire;
      end
    end

    always_ff @(posedge clk) begin
      if (ar_fire) begin
        issue_rob_burst_q <= ar_out.burst;
      end
    end

    assign issue_rob_burst_valid[p] = issue_rob_burst_valid_q;
    assign issue_rob_burst[p]       = issue_rob_burst_q;
  end

endmodule
