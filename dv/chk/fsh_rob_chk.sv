// Reorder buffer checker

module fsh_rob_chk
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic       [NUM_RD_PORTS-1:0]                    m_axi_rd_rvalid,
    input logic       [NUM_RD_PORTS-1:0]                    m_axi_rd_rready,
    input logic       [NUM_RD_PORTS-1:0][     AXI_ID_W-1:0] m_axi_rd_rid,
    input logic       [NUM_RD_PORTS-1:0]                    m_axi_rd_rlast,
    input logic       [NUM_RD_PORTS-1:0]                    rob_grad_beat_valid,
    input logic                                             rob_ctl_resp_valid,
    input logic                                             rob_idx_bag_ready,
    input logic                                             rob_deq_valid,
    input rel_t                                             rob_deq_piece,
    input logic                                             pool_pipe_en,
    input logic                                             rob_issue_free_valid,
    input logic       [NUM_RD_PORTS-1:0]                    issue_rob_burst_valid,
    input rob_burst_t [NUM_RD_PORTS-1:0]                    issue_rob_burst,
    input logic       [NUM_RD_PORTS-1:0]                    rob_issue_id_free_valid,
    input logic       [NUM_RD_PORTS-1:0]                    beat_valid,
    input logic       [NUM_RD_PORTS-1:0][  ROB_ENTRY_W-1:0] beat_entry,
    input logic                                             idx_rob_bag_valid,
    input bag_t                                             idx_rob_bag,
    input logic                                             issue_rob_alloc_valid,
    input rob_alloc_t                                       issue_rob_alloc,
    input logic       [NUM_RD_PORTS-1:0]                    done_valid_q,
    input logic       [NUM_RD_PORTS-1:0][  ROB_ENTRY_W-1:0] done_entry_q,
    input logic       [NUM_RD_PORTS-1:0]                    done_err_q,
    input logic                                             sel_valid,
    input rob_rd_t                                          sel_rd,
    input logic                                             rob_cmd_stray,
    input logic                                             rob_issue_free_data,
    input logic       [NUM_RD_PORTS-1:0][    ROB_BANKS-1:0] bank_rd_en,
    input logic       [   HOT_BANKS-1:0]                    rob_hot_rd_en,
    input logic       [   HOT_BANKS-1:0][HOT_CODEWORDS-1:0] rob_hot_rd_check,
    input logic                                             s1_valid_q,
    input logic                                             s1_hot_q,
    input logic       [   HOT_BANKS-1:0]                    s1_hot_read_q
);

  localparam int GAP_W = $clog2(FP_ADD_STAGES + 1);
  localparam int DRAIN_GAP_W = $clog2(ROB_MULT_DRAIN + 1);
  localparam int CTL_IDS = 1 << (CTRL_REQ_W + CTRL_TAG_W);
  localparam int CTL_COUNT_W = ROB_CTL_BURSTS_W + 1;

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |->
      (m_axi_rd_rready == '0) && !rob_ctl_resp_valid && !rob_idx_bag_ready && !rob_deq_valid &&
      !rob_issue_free_valid && (rob_issue_id_free_valid == '0))
  else $error("fsh_rob_chk: valid or ready set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Read data always accepted once out of reset
  a_rready :
  assert property (1'b1 |=> m_axi_rd_rready == '1)
  else $error("fsh_rob_chk: rready low outside reset");

  // Release register holds while the pipeline is stalled
  a_release_hold :
  assert property (!pool_pipe_en |=> $stable(
      rob_deq_valid
  ) && (!rob_deq_valid || $stable(
      rob_deq_piece
  )))
  else $error("fsh_rob_chk: release register changed while stalled");

  // A row lands on one port only
  if (NUM_RD_PORTS > 1) begin : g_two_ports
    a_entry_one_port :
    assert property (!(beat_valid[0] && beat_valid[1] && (beat_entry[0] == beat_entry[1])))
    else $error("fsh_rob_chk: entry %0d written by both ports", beat_entry[0]);
  end

  // Direct IDs, from their ID-table write to the beat with RLAST. Their beats
  // go to the gradient unit two cycles after the R handshake and never to a
  // line store, so no row-table entry or scale-and-bias word sees them.
  localparam int IDS = 1 << RD_ID_W;

  logic [NUM_RD_PORTS-1:0][IDS-1:0] direct_live_q;
  logic [NUM_RD_PORTS-1:0] r1_valid_q;
  logic [NUM_RD_PORTS-1:0][AXI_ID_W-1:0] r1_id_q;
  logic [NUM_RD_PORTS-1:0] r1_last_q;
  logic [NUM_RD_PORTS-1:0] r1_direct;
  logic [NUM_RD_PORTS-1:0] r2_direct_q;

  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      r1_direct[p] = r1_valid_q[p] && !r1_id_q[p][AXI_ID_W-1] &&
          direct_live_q[p][r1_id_q[p][RD_ID_W-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_live_q <= '0;
      r1_valid_q    <= '0;
      r2_direct_q   <= '0;
    end else begin
      r1_valid_q  <= m_axi_rd_rvalid;
      r2_direct_q <= r1_direct;
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (r1_direct[p] && r1_last_q[p]) begin
          direct_live_q[p][r1_id_q[p][RD_ID_W-1:0]] <= 1'b0;
        end
        if (issue_rob_burst_valid[p] && !issue_rob_burst[p].ctl) begin
          direct_live_q[p][issue_rob_burst[p].id] <= issue_rob_burst[p].direct;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    r1_id_q   <= m_axi_rd_rid;
    r1_last_q <= m_axi_rd_rlast;
  end

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_direct
    a_direct_beat :
    assert property (rob_grad_beat_valid[p] == r2_direct_q[p])
    else $error("fsh_rob_chk: port %0d direct beat %0d, expected %0d", p, rob_grad_beat_valid[p],
                r2_direct_q[p]);

    a_direct_no_line :
    assert property (r2_direct_q[p] |-> !beat_valid[p])
    else $error("fsh_rob_chk: port %0d direct beat written to the line store", p);

    c_direct_beat :
    cover property (rob_grad_beat_valid[p]);
  end

  // Enabled cycles since the last piece into each accumulator lane half
  logic [NUM_ACC-1:0][1:0][GAP_W-1:0] gap_q;
  logic taken;
  logic [1:0] taken_halves;
  logic spaced;

  assign taken = rob_deq_valid && pool_pipe_en && !rob_deq_piece.ctl.empty;
  assign taken_halves = (rob_deq_piece.ctl.fmt != FMT_FP32) ? 2'b11 :
                        (rob_deq_piece.ctl.half ? 2'b10 : 2'b01);

  always_comb begin
    spaced = 1'b1;
    for (int h = 0; h < 2; h++) begin
      if (taken_halves[h] && (gap_q[rob_deq_piece.ctl.acc][h] < GAP_W'(FP_ADD_STAGES))) begin
        spaced = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '1;
    end else if (pool_pipe_en) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        for (int h = 0; h < 2; h++) begin
          if (taken && (rob_deq_piece.ctl.acc == ACC_W'(a)) && taken_halves[h]) begin
            gap_q[a][h] <= GAP_W'(1);
          end else if (gap_q[a][h] != '1) begin
            gap_q[a][h] <= gap_q[a][h] + GAP_W'(1);
          end
        end
      end
    end
  end

  a_spacing :
  assert property (taken |-> spaced)
  else
    $error(
        "fsh_rob_chk: accumulator %0d lanes used again within %0d enabled cycles",
        rob_deq_piece.ctl.acc,
        FP_ADD_STAGES
    );

  // Enabled cycles since the last mean piece with rows
  logic [DRAIN_GAP_W-1:0] mean_gap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_gap_q <= '1;
    end else if (pool_pipe_en) begin
      if (taken && (rob_deq_piece.ctl.mode == MODE_MEAN)) begin
        mean_gap_q <= DRAIN_GAP_W'(1);
      end else if (mean_gap_q != '1) begin
        mean_gap_q <= mean_gap_q + DRAIN_GAP_W'(1);
      end
    end
  end

  a_mult_drain :
  assert property (taken && (rob_deq_piece.ctl.mode == MODE_WSUM) |->
      (mean_gap_q >= DRAIN_GAP_W'(ROB_MULT_DRAIN)))
  else $error("fsh_rob_chk: weighted piece %0d enabled cycles after a mean piece", mean_gap_q);

  // Control bursts outstanding on every control ID of port 0
  logic [CTL_COUNT_W-1:0] ctl_count_q[CTL_IDS];
  logic ctl_beat_q;
  logic [RD_ID_W-1:0] ctl_id_q;
  logic ctl_last_q;
  logic ctl_hit;
  logic ctl_hit_q;
  logic ctl_issue;
  logic [RD_ID_W-1:0] ctl_issue_id;

  assign ctl_issue = issue_rob_burst_valid[0] && issue_rob_burst[0].ctl;
  assign ctl_issue_id = issue_rob_burst[0].id;
  assign ctl_hit = ctl_beat_q && (ctl_count_q[ctl_id_q] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_beat_q <= 1'b0;
      ctl_hit_q  <= 1'b0;
      for (int i = 0; i < CTL_IDS; i++) begin
        ctl_count_q[i] <= '0;
      end
    end else begin
      ctl_beat_q <= m_axi_rd_rvalid[0] && m_axi_rd_rid[0][AXI_ID_W-1];
      ctl_id_q   <= m_axi_rd_rid[0][RD_ID_W-1:0];
      ctl_last_q <= m_axi_rd_rlast[0];
      ctl_hit_q  <= ctl_hit;
      for (int i = 0; i < CTL_IDS; i++) begin
        ctl_count_q[i] <= ctl_count_q[i] +
            CTL_COUNT_W'(ctl_issue && (ctl_issue_id == RD_ID_W'(i))) -
            CTL_COUNT_W'(ctl_hit && ctl_last_q && (ctl_id_q == RD_ID_W'(i)));
      end
    end
  end

  a_ctl_bursts :
  assert property (ctl_issue |-> (ctl_count_q[ctl_issue_id] < CTL_COUNT_W'((1 << ROB_CTL_BURSTS_W) - 1)))
  else
    $error(
        "fsh_rob_chk: more than %0d control bursts on ID %0h",
        (1 << ROB_CTL_BURSTS_W) - 1,
        ctl_issue_id
    );

  a_ctl_resp :
  assert property (rob_ctl_resp_valid == ctl_hit_q)
  else $error("fsh_rob_chk: control response %0d, expected %0d", rob_ctl_resp_valid, ctl_hit_q);

  // Cache reads. Read data arrive one cycle after rob_hot_rd_en and are held
  // until the next read, which can come only with the next enabled cycle, so
  // the release register takes exactly the beats read for its piece.
  a_hot_rd_enabled :
  assert property ((rob_hot_rd_en != '0) |-> pool_pipe_en && sel_valid && sel_rd.hot)
  else $error("fsh_rob_chk: cache read outside an enabled selection of a hit piece");

  a_hot_rd_alone :
  assert property ((rob_hot_rd_en != '0) |-> (bank_rd_en == '0))
  else $error("fsh_rob_chk: cache and line-store reads in one cycle");

  a_hot_rd_capture :
  assert property ((rob_hot_rd_en != '0) |=> s1_valid_q && s1_hot_q && (s1_hot_read_q == $past(
      rob_hot_rd_en
  )))
  else $error("fsh_rob_chk: cache read not followed by its piece in the first release stage");

  for (genvar b = 0; b < HOT_BANKS; b++) begin : g_hot_bank
    a_hot_check_read :
    assert property ((rob_hot_rd_check[b] != '0) |-> rob_hot_rd_en[b])
    else $error("fsh_rob_chk: codewords of cache bank %0d checked without a read", b);
  end

  // Hit rows never own line-store space, so their entries return none
  logic [ROB_ENTRIES-1:0] entry_hot_q;
  logic [ROB_ENTRY_W-1:0] free_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ptr_q <= '0;
    end else if (rob_issue_free_valid) begin
      free_ptr_q <= free_ptr_q + ROB_ENTRY_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_rob_alloc_valid) begin
      entry_hot_q[issue_rob_alloc.entry] <= issue_rob_alloc.hot;
    end
  end

  a_hot_free :
  assert property (rob_issue_free_valid && entry_hot_q[free_ptr_q] |-> !rob_issue_free_data)
  else $error("fsh_rob_chk: hit row %0d returned line-store beats", free_ptr_q);

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_hot_beat
    a_hot_no_beat :
    assert property (beat_valid[p] |-> !entry_hot_q[beat_entry[p]])
    else $error("fsh_rob_chk: port %0d beat for hit row %0d", p, beat_entry[p]);
  end

  // Cover points
  c_rob_hot_read :
  cover property (rob_hot_rd_en != '0);

  c_rob_hot_ue :
  cover property (rob_deq_valid && pool_pipe_en && (rob_deq_piece.ctl.err == ERR_ECC_UE));

  // Track the rows of the recent bags in request order. Row-table entries
  // are allocated in that order, so each entry maps to one row number.
  localparam int BAGS_KEPT = 64;

  int unsigned bag_first_q[$];
  int unsigned bag_rows_q[$];
  int unsigned rows_tokened_q;
  int unsigned rows_allocated_q;
  int unsigned entry_row_q[ROB_ENTRIES];
  bit entry_done_q[ROB_ENTRIES];
  bit err_after_next;

  function automatic bit row_done(int unsigned row);
    for (int e = 0; e < ROB_ENTRIES; e++) begin
      if (entry_row_q[e] == row && entry_done_q[e]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Find whether an erroring row closes its bag after the next bag has fully returned
  function automatic bit closes_after_next(int unsigned row);
    for (int b = 0; b + 1 < bag_first_q.size(); b++) begin
      if (row == bag_first_q[b] + bag_rows_q[b] - 1) begin
        if (bag_first_q[b+1] + bag_rows_q[b+1] > rows_allocated_q) return 1'b0;
        for (int r = 0; r < bag_rows_q[b+1]; r++) begin
          if (!row_done(bag_first_q[b+1] + r)) return 1'b0;
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    err_after_next <= 1'b0;
    if (!rst_n) begin
      bag_first_q.delete();
      bag_rows_q.delete();
      rows_tokened_q   <= 0;
      rows_allocated_q <= 0;
      for (int e = 0; e < ROB_ENTRIES; e++) entry_done_q[e] <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (done_valid_q[p] && done_err_q[p] && closes_after_next(
                entry_row_q[done_entry_q[p]]
            )) begin
          err_after_next <= 1'b1;
        end
      end
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (done_valid_q[p]) entry_done_q[done_entry_q[p]] <= 1'b1;
      end
      if (issue_rob_alloc_valid) begin
        entry_row_q[issue_rob_alloc.entry] <= rows_allocated_q;
        entry_done_q[issue_rob_alloc.entry] <= issue_rob_alloc.bursts == '0;
        rows_allocated_q <= rows_allocated_q + 1;
      end
      if (idx_rob_bag_valid && rob_idx_bag_ready && idx_rob_bag.rows != '0) begin
        bag_first_q.push_back(rows_tokened_q);
        bag_rows_q.push_back(int'(idx_rob_bag.rows));
        rows_tokened_q <= rows_tokened_q + int'(idx_rob_bag.rows);
        if (bag_first_q.size() > BAGS_KEPT) begin
          void'(bag_first_q.pop_front());
          void'(bag_rows_q.pop_front());
        end
      end
    end
  end

  c_rob_err_last_row_after_next :
  cover property (err_after_next);

  // A read error of one sample released after an index range error of the next
  logic [SERIAL_W-1:0] range_serial_q;
  logic range_seen_q;
  logic piece_taken;

  assign piece_taken = rob_deq_valid && pool_pipe_en && !rob_deq_piece.ctl.empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_seen_q <= 1'b0;
    end else if (piece_taken && rob_deq_piece.ctl.err == ERR_IDX_RANGE) begin
      range_seen_q   <= 1'b1;
      range_serial_q <= rob_deq_piece.ctl.meta.serial;
    end
  end

  c_rob_rd_err_after_later_range :
  cover property (piece_taken && rob_deq_piece.ctl.err == ERR_RD && range_seen_q &&
                  range_serial_q == rob_deq_piece.ctl.meta.serial + SERIAL_W'(1));

  c_rob_stray :
  cover property (rob_cmd_stray);

  if (NUM_RD_PORTS > 1) begin : g_two_ports_cover
    c_rob_two_ports_done :
    cover property (done_valid_q[0] && done_valid_q[1] && issue_rob_alloc_valid && sel_valid);
  end

endmodule

bind fsh_rob fsh_rob_chk #(
    .NUM_RD_PORTS(NUM_RD_PORTS)
) u_fsh_rob_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .m_axi_rd_rvalid        (m_axi_rd_rvalid),
    .m_axi_rd_rready        (m_axi_rd_rready),
    .m_axi_rd_rid           (m_axi_rd_rid),
    .m_axi_rd_rlast         (m_axi_rd_rlast),
    .rob_grad_beat_valid    (rob_grad_beat_valid),
    .rob_ctl_resp_valid     (rob_ctl_resp_valid),
    .rob_idx_bag_ready      (rob_idx_bag_ready),
    .rob_deq_valid          (rob_deq_valid),
    .rob_deq_piece          (rob_deq_piece),
    .pool_pipe_en           (pool_pipe_en),
    .rob_issue_free_valid   (rob_issue_free_valid),
    .issue_rob_burst_valid  (issue_rob_burst_valid),
    .issue_rob_burst        (issue_rob_burst),
    .rob_issue_id_free_valid(rob_issue_id_free_valid),
    .beat_valid             (beat_valid),
    .beat_entry             (beat_entry),
    .idx_rob_bag_valid      (idx_rob_bag_valid),
    .idx_rob_bag            (idx_rob_bag),
    .issue_rob_alloc_valid  (issue_rob_alloc_valid),
    .issue_rob_alloc        (issue_rob_alloc),
    .done_valid_q           (done_valid_q),
    .done_entry_q           (done_entry_q),
    .done_err_q             (done_err_q),
    .sel_valid              (sel_valid),
    .sel_rd                 (sel_rd),
    .rob_cmd_stray          (rob_cmd_stray),
    .rob_issue_free_data    (rob_issue_free.data),
    .bank_rd_en             (bank_rd_en),
    .rob_hot_rd_en          (rob_hot_rd_en),
    .rob_hot_rd_check       (rob_hot_rd_check),
    .s1_valid_q             (s1_valid_q),
    .s1_hot_q               (s1_hot_q),
    .s1_hot_read_q          (s1_hot_read_q)
);
