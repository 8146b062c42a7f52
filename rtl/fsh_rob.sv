// Reorder buffer

module fsh_rob
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS,
    parameter int IDS_PER_PORT = DEFAULT_IDS_PER_PORT
) (
    input logic clk,
    input logic rst_n,

    // Read data channels
    input  logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rvalid,
    output logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rready,
    input  logic [NUM_RD_PORTS-1:0][  AXI_ID_W-1:0] m_axi_rd_rid,
    input  logic [NUM_RD_PORTS-1:0][AXI_DATA_W-1:0] m_axi_rd_rdata,
    input  logic [NUM_RD_PORTS-1:0][           1:0] m_axi_rd_rresp,
    input  logic [NUM_RD_PORTS-1:0]                 m_axi_rd_rlast,

    // Control responses
    output logic   rob_ctl_resp_valid,
    output cresp_t rob_ctl_resp,

    // Direct read beats to the gradient unit
    output logic   [NUM_RD_PORTS-1:0] rob_grad_beat_valid,
    output dbeat_t                    rob_grad_beat      [NUM_RD_PORTS],

    // Bag tokens
    input  logic idx_rob_bag_valid,
    output logic rob_idx_bag_ready,
    input  bag_t idx_rob_bag,

    // Release to the dequantizer
    output logic rob_deq_valid,
    output rel_t rob_deq_piece,
    input  logic pool_pipe_en,

    // Scratchpad sample counts
    input logic [SERIAL_W-1:0] spad_rob_granted,
    input logic [SERIAL_W-1:0] spad_rob_written,

    // Stray responses
    output logic rob_cmd_stray,

    // Hot-row cache data-store reads
    output logic [HOT_BANKS-1:0]                      rob_hot_rd_en,
    output logic [HOT_BANKS-1:0][HOT_BANK_ADDR_W-1:0] rob_hot_rd_addr,
    output logic [HOT_BANKS-1:0][  HOT_CODEWORDS-1:0] rob_hot_rd_check,
    input  logic [HOT_BANKS-1:0][     AXI_DATA_W-1:0] hot_rob_rd_data,
    input  logic [HOT_BANKS-1:0]                      hot_rob_rd_ue,

    // Issuer
    input  logic                                       issue_rob_alloc_valid,
    input  rob_alloc_t                                 issue_rob_alloc,
    input  logic       [NUM_RD_PORTS-1:0]              issue_rob_burst_valid,
    input  rob_burst_t [NUM_RD_PORTS-1:0]              issue_rob_burst,
    output logic                                       rob_issue_free_valid,
    output rob_free_t                                  rob_issue_free,
    output logic       [NUM_RD_PORTS-1:0]              rob_issue_id_free_valid,
    output logic       [NUM_RD_PORTS-1:0][RD_ID_W-1:0] rob_issue_id_free_id
);

  // Read data ready in every cycle out of reset
  assign m_axi_rd_rready = {NUM_RD_PORTS{rst_n}};

  // Read data ports, of which only port 0 carries control reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_RD_PORTS-1:0] port_ctl_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  cresp_t port_ctl_resp[NUM_RD_PORTS];
  logic [NUM_RD_PORTS-1:0] port_stray;
  logic [NUM_RD_PORTS-1:0] beat_valid;
  logic [NUM_RD_PORTS-1:0][ROB_ENTRY_W-1:0] beat_entry;
  logic [NUM_RD_PORTS-1:0] beat_err;
  logic [NUM_RD_PORTS-1:0] beat_last;
  logic [NUM_RD_PORTS-1:0][ROB_BANKS-1:0] bank_rd_en;
  logic [NUM_RD_PORTS-1:0][ROB_BANKS-1:0][ROB_BANK_ADDR_W-1:0] bank_rd_addr;
  logic [NUM_RD_PORTS-1:0][ROB_BANKS-1:0][AXI_DATA_W-1:0] bank_rd_data;
  logic [NUM_RD_PORTS-1:0] sb_rd_en;
  logic [ROB_ENTRY_W-1:0] sb_rd_addr;
  logic [NUM_RD_PORTS-1:0][ROB_SB_W-1:0] sb_rd_data;

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_port
    fsh_rob_rport #(
        .PORT        (p),
        .IDS_PER_PORT(IDS_PER_PORT)
    ) u_rport (
        .clk          (clk),
        .rst_n        (rst_n),
        .rvalid       (m_axi_rd_rvalid[p]),
        .rid          (m_axi_rd_rid[p]),
        .rdata        (m_axi_rd_rdata[p]),
        .rresp        (m_axi_rd_rresp[p]),
        .rlast        (m_axi_rd_rlast[p]),
        .burst_valid  (issue_rob_burst_valid[p]),
        .burst        (issue_rob_burst[p]),
        .id_free_valid(rob_issue_id_free_valid[p]),
        .id_free_id   (rob_issue_id_free_id[p]),
        .ctl_valid    (port_ctl_valid[p]),
        .ctl_resp     (port_ctl_resp[p]),
        .stray        (port_stray[p]),
        .beat_valid   (beat_valid[p]),
        .beat_entry   (beat_entry[p]),
        .beat_err     (beat_err[p]),
        .beat_last    (beat_last[p]),
        .direct_valid (rob_grad_beat_valid[p]),
        .direct_beat  (rob_grad_beat[p]),
        .bank_rd_en   (bank_rd_en[p]),
        .bank_rd_addr (bank_rd_addr[p]),
        .bank_rd_data (bank_rd_data[p]),
        .sb_rd_en     (sb_rd_en[p]),
        .sb_rd_addr   (sb_rd_addr),
        .sb_rd_data   (sb_rd_data[p])
    );
  end

  assign rob_ctl_resp_valid = port_ctl_valid[0];
  assign rob_ctl_resp       = port_ctl_resp[0];

  logic rob_cmd_stray_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_cmd_stray_q <= 1'b0;
    end else begin
      rob_cmd_stray_q <= |port_stray;
    end
  end

  assign rob_cmd_stray = rob_cmd_stray_q;

  // Row arrival flags
  logic [ROB_ENTRIES-1:0][ROB_BURSTS_W-1:0] entry_bursts_q;
  logic [ROB_ENTRIES-1:0] entry_err_q;
  logic [ROB_ENTRIES-1:0] entry_released_q;
  logic [NUM_RD_PORTS-1:0] row_done;
  logic [NUM_RD_PORTS-1:0] row_done_err;
  logic [NUM_RD_PORTS-1:0] done_valid_q;
  logic [NUM_RD_PORTS-1:0][ROB_ENTRY_W-1:0] done_entry_q;
  logic [NUM_RD_PORTS-1:0] done_err_q;
  logic [ROB_ENTRY_W-1:0] look_entry;
  logic look_done;
  logic look_err;
  logic win_rel_valid;
  logic [ROB_ENTRY_W-1:0] win_rel_entry;
  logic [ROB_ENTRY_W-1:0] tail_q;
  logic tail_go;

  // Completion of a row on its last burst
  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      row_done[p] = beat_valid[p] && beat_last[p] &&
                    (entry_bursts_q[beat_entry[p]] == ROB_BURSTS_W'(1));
      row_done_err[p] = entry_err_q[beat_entry[p]] || beat_err[p];
    end
  end

  assign look_done = (entry_bursts_q[look_entry] == '0);
  assign look_err  = entry_err_q[look_entry];
  assign tail_go   = entry_released_q[tail_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_bursts_q   <= '0;
      entry_err_q      <= '0;
      entry_released_q <= '0;
      done_valid_q     <= '0;
    end else begin
      for (int e = 0; e < ROB_ENTRIES; e++) begin
        if (issue_rob_alloc_valid && (issue_rob_alloc.entry == ROB_ENTRY_W'(e))) begin
          entry_bursts_q[e] <= issue_rob_alloc.bursts;
          entry_err_q[e]    <= 1'b0;
        end else begin
          for (int p = 0; p < NUM_RD_PORTS; p++) begin
            if (beat_valid[p] && (beat_entry[p] == ROB_ENTRY_W'(e))) begin
              if (beat_err[p]) begin
                entry_err_q[e] <= 1'b1;
              end
              if (beat_last[p]) begin
                entry_bursts_q[e] <= entry_bursts_q[e] - ROB_BURSTS_W'(1);
              end
            end
          end
        end
        if (win_rel_valid && (win_rel_entry == ROB_ENTRY_W'(e))) begin
          entry_released_q[e] <= 1'b1;
        end else if (tail_go && (tail_q == ROB_ENTRY_W'(e))) begin
          entry_released_q[e] <= 1'b0;
        end
      end
      done_valid_q <= row_done;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (row_done[p]) begin
        done_entry_q[p] <= beat_entry[p];
        done_err_q[p]   <= row_done_err[p];
      end
    end
  end

  // Window and selection
  logic sel_valid;
  rob_piece_t sel_piece;
  rob_rd_t sel_rd;

  fsh_rob_win #(
      .NUM_RD_PORTS(NUM_RD_PORTS)
  ) u_win (
      .clk         (clk),
      .rst_n       (rst_n),
      .bag_valid   (idx_rob_bag_valid),
      .bag_ready   (rob_idx_bag_ready),
      .bag         (idx_rob_bag),
      .alloc_valid (issue_rob_alloc_valid),
      .alloc       (issue_rob_alloc),
      .look_entry  (look_entry),
      .look_done   (look_done),
      .look_err    (look_err),
      .done_valid  (done_valid_q),
      .done_entry  (done_entry_q),
      .done_err    (done_err_q),
      .pool_pipe_en(pool_pipe_en),
      .granted     (spad_rob_granted),
      .written     (spad_rob_written),
      .sel_valid   (sel_valid),
      .sel_piece   (sel_piece),
      .sel_rd      (sel_rd),
      .rel_valid   (win_rel_valid),
      .rel_entry   (win_rel_entry)
  );

  // Read the beats of the selected piece from its port's line store
  always_comb begin
    bank_rd_en   = '0;
    bank_rd_addr = '0;
    sb_rd_en     = '0;
    for (int j = 0; j < REL_BEATS; j++) begin
      logic [ROB_BEAT_W-1:0] beat;
      beat = sel_rd.beat[ROB_BEAT_W-1:0] + ROB_BEAT_W'(j);
      if (sel_valid && !sel_rd.hot && (2'(j) < sel_rd.reads)) begin
        bank_rd_en[sel_rd.port][beat[ROB_BANK_W-1:0]] = 1'b1;
      end
      bank_rd_addr[sel_rd.port][beat[ROB_BANK_W-1:0]] = beat[ROB_BEAT_W-1:ROB_BANK_W];
    end
    sb_rd_en[sel_rd.port] = sel_valid && !sel_rd.hot && sel_rd.sb;
  end

  assign sb_rd_addr = sel_rd.entry;

  // Read a hit piece from the cache, checking only the codewords of row elements
  logic [REL_BEATS*HOT_CODEWORDS-1:0] hot_check;

  always_comb begin
    for (int w = 0; w < REL_BEATS * HOT_CODEWORDS; w++) begin
      hot_check[w] = (ROB_CHECK_W'(w) >= ROB_CHECK_W'({sel_piece.gran, 1'b0})) &&
                     (ROB_CHECK_W'(w) < sel_rd.check_end);
    end
  end

  always_comb begin
    rob_hot_rd_en    = '0;
    rob_hot_rd_addr  = '0;
    rob_hot_rd_check = '0;
    for (int j = 0; j < REL_BEATS; j++) begin
      logic [HOT_BEAT_W-1:0] beat;
      beat = HOT_BEAT_W'(sel_rd.beat) + HOT_BEAT_W'(j);
      if (sel_valid && sel_rd.hot && (2'(j) < sel_rd.reads)) begin
        rob_hot_rd_en[beat[ROB_BANK_W-1:0]]    = 1'b1;
        rob_hot_rd_check[beat[ROB_BANK_W-1:0]] = hot_check[j*HOT_CODEWORDS+:HOT_CODEWORDS];
      end
      rob_hot_rd_addr[beat[ROB_BANK_W-1:0]] = beat[HOT_BEAT_W-1:ROB_BANK_W];
    end
  end

  // Scale and bias of hit rows, written at allocation
  logic hot_sb_rd_en;
  logic [HOT_SB_W-1:0] hot_sb_rd_data;

  assign hot_sb_rd_en = sel_valid && sel_rd.hot && sel_rd.sb;

  fsh_ram_1r1w #(
      .WIDTH(HOT_SB_W),
      .DEPTH(ROB_ENTRIES)
  ) u_hot_scale_bias (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (issue_rob_alloc_valid && issue_rob_alloc.hot),
      .wr_addr(issue_rob_alloc.entry),
      .wr_data(issue_rob_alloc.sb),
      .rd_en  (hot_sb_rd_en),
      .rd_addr(sel_rd.entry),
      .rd_data(hot_sb_rd_data)
  );

  // Release pipeline, advancing with the pooling unit
  logic s1_valid_q;
  rob_piece_t s1_piece_q;
  logic [RD_PORT_W-1:0] s1_port_q;
  logic [ROB_BANK_W-1:0] s1_rot_q;
  logic s1_sb_q;
  logic s1_hot_q;
  logic [HOT_BANKS-1:0] s1_hot_read_q;
  logic s2_valid_q;
  rel_t s2_piece_q;
  rel_t s2_piece_d;

  always_comb begin
    logic [REL_BEATS-1:0][AXI_DATA_W-1:0] beats;
    logic [ROB_SB_W-1:0] sb;

    for (int j = 0; j < REL_BEATS; j++) begin
      if (s1_hot_q) begin
        beats[j] = hot_rob_rd_data[ROB_BANK_W'(s1_rot_q+ROB_BANK_W'(j))];
      end else begin
        beats[j] = bank_rd_data[s1_port_q][ROB_BANK_W'(s1_rot_q+ROB_BANK_W'(j))];
      end
    end
    if (!s1_sb_q) begin
      sb = '0;
    end else if (s1_hot_q) begin
      sb = hot_sb_rd_data;
    end else begin
      sb = sb_rd_data[s1_port_q];
    end
    s2_piece_d = '{
        ctl: s1_piece_q.ctl,
        last_piece: s1_piece_q.last_piece,
        scale: sb[31:0],
        bias: sb[63:32],
        gran: s1_piece_q.gran,
        data: beats
    };

    // Poison the piece on an uncorrectable codeword of the row
    if (s1_hot_q && |(hot_rob_rd_ue & s1_hot_read_q)) begin
      s2_piece_d.ctl.poison = 1'b1;
      s2_piece_d.ctl.err    = err_first(s1_piece_q.ctl.err, ERR_ECC_UE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (pool_pipe_en) begin
      s1_valid_q <= sel_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pool_pipe_en) begin
      s1_piece_q <= sel_piece;
      s1_port_q  <= sel_rd.port;
      s1_rot_q   <= sel_rd.beat[ROB_BANK_W-1:0];
      s1_sb_q    <= sel_valid && sel_rd.sb;
      s1_hot_q   <= sel_rd.hot;
      s1_hot_read_q <= rob_hot_rd_en;
      s2_piece_q <= s2_piece_d;
    end
  end

  assign rob_deq_valid = s2_valid_q;
  assign rob_deq_piece = s2_piece_q;

  // Reclaim entries and data-store space in allocation order
  rob_free_t alloc_free;
  logic rob_issue_free_valid_q;

  assign alloc_free = '{
          data: (issue_rob_alloc.bursts != '0),
          port: issue_rob_alloc.port,
          beats: issue_rob_alloc.beats
      };

  fsh_ram_1r1w #(
      .WIDTH($bits(rob_free_t)),
      .DEPTH(ROB_ENTRIES)
  ) u_free_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (issue_rob_alloc_valid),
      .wr_addr(issue_rob_alloc.entry),
      .wr_data(alloc_free),
      .rd_en  (tail_go),
      .rd_addr(tail_q),
      .rd_data(rob_issue_free)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q                 <= '0;
      rob_issue_free_valid_q <= 1'b0;
    end else begin
      rob_issue_free_valid_q <= tail_go;
      if (tail_go) begin
        tail_q <= tail_q + ROB_ENTRY_W'(1);
      end
    end
  end

  assign rob_issue_free_valid = rob_issue_free_valid_q;

endmodule
