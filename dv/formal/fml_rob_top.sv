// Reorder buffer proof harness

module fml_rob_top
  import fsh_pkg::*;
#(
    parameter  int NUM_RD_PORTS = 2,
    parameter  int IDS_PER_PORT = 4,
    parameter  int BAGS         = 4,
    localparam int P            = NUM_RD_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the index fetch
    input logic        any_bag,
    input logic [ 1:0] any_rows,
    input logic [ 2:0] any_fmt,
    input logic [ 1:0] any_mode,
    input logic        any_bag_poison,
    input logic        any_row,
    input logic [11:4] any_row_addr,
    input logic        any_row_poison,

    // Free choices of the pooling unit, the scratchpad and the memory
    input logic                                   any_pipe_en,
    input logic                                   any_grant,
    input logic                                   any_write,
    input logic [P-1:0]                           any_arready,
    input logic [P-1:0]                           any_beat,
    input logic [P-1:0][$clog2(IDS_PER_PORT)-1:0] any_beat_id,
    input logic [P-1:0][                     1:0] any_rresp
);

  localparam int BAG_W = $clog2(BAGS + 1);

  logic idx_issue_row_valid;
  logic issue_idx_row_ready;
  rowreq_t idx_issue_row;
  hotreq_t hot_issue_row;
  logic idx_rob_bag_valid;
  logic rob_idx_bag_ready;
  bag_t idx_rob_bag;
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
  logic rob_deq_valid;
  rel_t rob_deq_piece;
  logic pool_pipe_en;
  logic [SERIAL_W-1:0] spad_rob_granted;
  logic [SERIAL_W-1:0] spad_rob_written;

  // Index fetch stand-in: samples of two features at D = 16, each bag's
  // token ahead of its zero to three rows, at most BAGS bags not yet released
  logic gen_rows_q;
  logic [1:0] gen_left_q;
  logic gen_feature_q;
  fmt_e gen_fmt_q;
  logic [31:0] gen_tag_q;
  logic [SAMPLE_W-1:0] gen_sample_q;
  logic [BAG_W-1:0] bags_out_q;
  logic bag_fire;
  logic row_fire;
  logic bag_done;
  fmt_e bag_fmt;
  logic [7:0] row_bytes;
  logic [7:0] row_end;
  logic [7:0] sb_offset;

  assign bag_fmt = any_fmt > 3'd4 ? FMT_FP32 : fmt_e'(any_fmt);
  assign idx_rob_bag_valid = rst_n && !gen_rows_q && any_bag && bags_out_q != BAG_W'(BAGS);
  assign bag_fire = idx_rob_bag_valid && rob_idx_bag_ready;
  assign idx_issue_row_valid = rst_n && gen_rows_q && any_row;
  assign row_fire = idx_issue_row_valid && issue_idx_row_ready;
  assign bag_done = rob_deq_valid && pool_pipe_en && rob_deq_piece.last_piece &&
      (rob_deq_piece.ctl.empty || rob_deq_piece.ctl.last_row);

  always_comb begin
    idx_rob_bag = '0;
    idx_rob_bag.meta.sample = gen_sample_q;
    idx_rob_bag.meta.last_feature = FEAT_W'(1);
    idx_rob_bag.feature = FEAT_W'(gen_feature_q);
    idx_rob_bag.fmt = bag_fmt;
    idx_rob_bag.mode = any_mode == 2'd3 ? MODE_SUM : mode_e'(any_mode);
    idx_rob_bag.recip = FP32_ONE;
    idx_rob_bag.poison = any_bag_poison && any_rows == '0;
    idx_rob_bag.err = idx_rob_bag.poison ? ERR_OFFSET : ERR_NONE;
    idx_rob_bag.rows = BAG_LEN_W'(any_rows);
  end

  // Rows of 16 elements, with scale and bias after the elements when quantized
  always_comb begin
    case (gen_fmt_q)
      FMT_FP32: row_bytes = 8'd64;
      FMT_FP16, FMT_BF16: row_bytes = 8'd32;
      FMT_INT8: row_bytes = 8'd24;
      default: row_bytes = 8'd16;
    endcase
    row_end = {any_row_addr[5:4], 4'h0} + row_bytes;
    sb_offset = {any_row_addr[5:4], 4'h0} + (gen_fmt_q == FMT_INT8 ? 8'd16 : 8'd8);
    idx_issue_row = '0;
    idx_issue_row.addr[11:4] = any_row_addr;
    idx_issue_row.beats = ROW_BEATS_W'((int'(row_end) + 63) / 64);
    idx_issue_row.poison = any_row_poison;
    idx_issue_row.err = any_row_poison ? ERR_IDX_RANGE : ERR_NONE;
    idx_issue_row.weight = gen_tag_q;
    idx_issue_row.sb_en = gen_fmt_q inside {FMT_INT8, FMT_INT4};
    idx_issue_row.sb_beat = ROW_BEATS_W'(sb_offset[7:6]);
    idx_issue_row.sb_word = sb_offset[5:3];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_rows_q <= 1'b0;
      gen_left_q <= '0;
      gen_feature_q <= 1'b0;
      gen_fmt_q <= FMT_FP32;
      gen_tag_q <= '0;
      gen_sample_q <= '0;
      bags_out_q <= '0;
    end else begin
      bags_out_q <= bags_out_q + BAG_W'(bag_fire) - BAG_W'(bag_done);
      if (bag_fire) begin
        gen_rows_q <= any_rows != '0;
        gen_left_q <= any_rows;
        gen_fmt_q <= bag_fmt;
        gen_feature_q <= !gen_feature_q;
        if (gen_feature_q) gen_sample_q <= gen_sample_q + SAMPLE_W'(1);
      end
      if (row_fire) begin
        gen_tag_q  <= gen_tag_q + 32'd1;
        gen_left_q <= gen_left_q - 2'd1;
        if (gen_left_q == 2'd1) gen_rows_q <= 1'b0;
      end
    end
  end

  // Scratchpad stand-in: a sample is written once its bags have left, and a
  // slot is granted once the sample two before is written
  logic [SERIAL_W-1:0] samples_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_done_q   <= '0;
      spad_rob_written <= '0;
      spad_rob_granted <= SERIAL_W'(2);
    end else begin
      if (bag_done && rob_deq_piece.ctl.feature == FEAT_W'(1))
        samples_done_q <= samples_done_q + 1'b1;
      if (any_write && spad_rob_written != samples_done_q) begin
        spad_rob_written <= spad_rob_written + 1'b1;
      end
      if (any_grant && spad_rob_granted != spad_rob_written + SERIAL_W'(2)) begin
        spad_rob_granted <= spad_rob_granted + 1'b1;
      end
    end
  end

  assign pool_pipe_en = any_pipe_en;

  // Every request misses the hot-row cache
  assign hot_issue_row = '{req: idx_issue_row, hit: 1'b0, beat: '0, sb: '0};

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
      .grad_issue_rd_valid    (1'b0),
      .issue_grad_rd_ready    (),
      .grad_issue_rd          ('0),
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

  fsh_rob #(
      .NUM_RD_PORTS(NUM_RD_PORTS),
      .IDS_PER_PORT(IDS_PER_PORT)
  ) u_rob (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_axi_rd_rvalid        (m_axi_rd_rvalid),
      .m_axi_rd_rready        (),
      .m_axi_rd_rid           (m_axi_rd_rid),
      .m_axi_rd_rdata         ('0),
      .m_axi_rd_rresp         (m_axi_rd_rresp),
      .m_axi_rd_rlast         (m_axi_rd_rlast),
      .rob_ctl_resp_valid     (),
      .rob_ctl_resp           (),
      .rob_grad_beat_valid    (),
      .rob_grad_beat          (),
      .idx_rob_bag_valid      (idx_rob_bag_valid),
      .rob_idx_bag_ready      (rob_idx_bag_ready),
      .idx_rob_bag            (idx_rob_bag),
      .rob_deq_valid          (rob_deq_valid),
      .rob_deq_piece          (rob_deq_piece),
      .pool_pipe_en           (pool_pipe_en),
      .spad_rob_granted       (spad_rob_granted),
      .spad_rob_written       (spad_rob_written),
      .rob_cmd_stray          (),
      .rob_hot_rd_en          (),
      .rob_hot_rd_addr        (),
      .rob_hot_rd_check       (),
      .hot_rob_rd_data        ('0),
      .hot_rob_rd_ue          ('0),
      .issue_rob_alloc_valid  (issue_rob_alloc_valid),
      .issue_rob_alloc        (issue_rob_alloc),
      .issue_rob_burst_valid  (issue_rob_burst_valid),
      .issue_rob_burst        (issue_rob_burst),
      .rob_issue_free_valid   (rob_issue_free_valid),
      .rob_issue_free         (rob_issue_free),
      .rob_issue_id_free_valid(rob_issue_id_free_valid),
      .rob_issue_id_free_id   (rob_issue_id_free_id)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
  ) u_id_chk (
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

  fml_rob_chk #(
      .BAGS(BAGS)
  ) u_rob_chk (
      .clk                (clk),
      .rst_n              (rst_n),
      .idx_rob_bag_valid  (idx_rob_bag_valid),
      .rob_idx_bag_ready  (rob_idx_bag_ready),
      .idx_rob_bag        (idx_rob_bag),
      .idx_issue_row_valid(idx_issue_row_valid),
      .issue_idx_row_ready(issue_idx_row_ready),
      .idx_issue_row      (idx_issue_row),
      .rob_deq_valid      (rob_deq_valid),
      .rob_deq_piece      (rob_deq_piece),
      .pool_pipe_en       (pool_pipe_en)
  );

  // Invariants that make the induction close. Rows are numbered in request
  // order and bags in token order. Every bag not yet released is in exactly
  // one place: the bag queue, a window slot, or the release pipeline with its
  // last piece.
  localparam int ENTRIES = ROB_ENTRIES;
  localparam int SLOTS = ROB_SLOTS;
  localparam int QUEUE_DEPTH = ROB_BAG_QUEUE;
  localparam int QUEUE_PTR_W = $clog2(ROB_BAG_QUEUE);
  localparam int SOURCES = QUEUE_DEPTH + 3;
  localparam int ROWS_MAX = 3;
  localparam int SEQ_W = ROW_SEQ_W;
  localparam int NUM_W = SAMPLE_W + 1;
  localparam int INDEX_W = (ROB_ENTRY_W > QUEUE_PTR_W) ? ROB_ENTRY_W : QUEUE_PTR_W;
  localparam int COUNT_W = (INDEX_W > 6) ? INDEX_W + 4 : 10;

  // Counts stay far below 2 ** COUNT_W, and offsets from the tail below four
  // times the entries, so narrow arithmetic is exact here
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [NUM_W-1:0] num_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ROB_ENTRY_W+1:0] offset_t;

  // Bag number of a sample and feature
  function automatic num_t bag_num(logic [SAMPLE_W-1:0] sample, logic [FEAT_W-1:0] feature);
    return {sample, feature[0]};
  endfunction

  num_t pushed;
  num_t inserted;
  count_t queued;
  count_t skid_rows;
  count_t left_rows;
  count_t used_issue;
  count_t used_rob;
  count_t rows_ahead_count;
  seq_t tail_seq;
  seq_t rows_ahead;
  hotreq_t skid_out_row;
  hotreq_t skid_hold_row;

  // Records of the checker
  logic [BAGS-1:0] rec_valid;
  num_t rec_num[BAGS];
  count_t rec_count;

  always_comb begin
    rec_count = '0;
    for (int r = 0; r < BAGS; r++) begin
      rec_valid[r] = u_rob_chk.bags_q[r].valid;
      rec_num[r] = bag_num(u_rob_chk.bags_q[r].sample, u_rob_chk.bags_q[r].feature);
      rec_count += count_t'(rec_valid[r]);
    end
  end

  // Bag queue in order: head, spill, read register, then the RAM from the
  // read pointer
  logic [SOURCES-1:0] src_valid;
  bag_t src_bag[SOURCES];
  num_t src_num[SOURCES];
  count_t src_pos[SOURCES];
  count_t src_rows_before[SOURCES];
  count_t queued_rows;

  always_comb begin
    src_valid[0] = u_rob.u_win.u_bag_queue.head_valid_q;
    src_bag[0] = u_rob.u_win.u_bag_queue.head_bag_q;
    src_valid[1] = u_rob.u_win.u_bag_queue.spill_valid_q;
    src_bag[1] = u_rob.u_win.u_bag_queue.spill_bag_q;
    src_valid[2] = u_rob.u_win.u_bag_queue.read_q1;
    src_bag[2] = bag_t'(u_rob.u_win.u_bag_queue.u_ram.g_model.ram_rd_data_q);
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      src_valid[3+i] = count_t'(i) < count_t'(u_rob.u_win.u_bag_queue.stored_q);
      src_bag[3+i] = bag_t'(u_rob.u_win.u_bag_queue.u_ram.g_model.ram_mem_q[
          QUEUE_PTR_W'(u_rob.u_win.u_bag_queue.rd_ptr_q + QUEUE_PTR_W'(i))]);
    end
    queued = '0;
    queued_rows = '0;
    for (int i = 0; i < SOURCES; i++) begin
      src_num[i] = bag_num(src_bag[i].meta.sample, src_bag[i].feature);
      src_pos[i] = queued;
      src_rows_before[i] = queued_rows;
      if (src_valid[i]) begin
        queued += count_t'(1);
        queued_rows += count_t'(src_bag[i].rows[7:0]);
      end
    end
  end

  // Counters of the stand-in, the issuer and the row table
  always_comb begin
    skid_out_row = u_issue.u_row_skid.skid_out_data_q;
    skid_hold_row = u_issue.u_row_skid.skid_hold_data_q;
    pushed = {gen_sample_q, gen_feature_q};
    inserted = pushed - NUM_W'(queued);
    skid_rows = count_t'(u_issue.u_row_skid.skid_out_valid_q) +
        count_t'(u_issue.u_row_skid.skid_hold_valid_q);
    left_rows = gen_rows_q ? count_t'(gen_left_q) : '0;
    used_issue = count_t'(ENTRIES) - count_t'(u_issue.entry_credit_q) -
        count_t'(u_rob.rob_issue_free_valid_q);
    used_rob = used_issue - count_t'(u_issue.issue_rob_alloc_valid_q);
    tail_seq = u_rob.u_win.alloc_row_q - SEQ_W'(used_rob);
    rows_ahead = u_rob.u_win.row_sum_q - tail_seq;
    rows_ahead_count = used_issue + skid_rows + left_rows - queued_rows;
  end

  // Pieces in the release pipeline
  num_t s1_num;
  num_t s2_num;
  logic s1_bag_end;
  logic s2_bag_end;

  always_comb begin
    s1_num = bag_num(u_rob.s1_piece_q.ctl.meta.sample, u_rob.s1_piece_q.ctl.feature);
    s2_num = bag_num(u_rob.s2_piece_q.ctl.meta.sample, u_rob.s2_piece_q.ctl.feature);
    s1_bag_end = u_rob.s1_valid_q && u_rob.s1_piece_q.last_piece &&
        (u_rob.s1_piece_q.ctl.empty || u_rob.s1_piece_q.ctl.last_row);
    s2_bag_end = u_rob.s2_valid_q && u_rob.s2_piece_q.last_piece &&
        (u_rob.s2_piece_q.ctl.empty || u_rob.s2_piece_q.ctl.last_row);
  end

  // Window slots with their records
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0] slot_rows_left;
  num_t slot_num[SLOTS];
  count_t slot_age[SLOTS];
  count_t slot_room[SLOTS];
  count_t slot_owners[SLOTS];
  count_t slot_rows[SLOTS];
  count_t slot_next[SLOTS];
  logic [31:0] slot_first_tag[SLOTS];
  fmt_e slot_fmt[SLOTS];
  count_t slot_left[SLOTS];
  count_t slot_queued[SLOTS];
  count_t slot_in_pipe[SLOTS];
  count_t slot_fetched[SLOTS];
  seq_t slot_start[SLOTS];
  seq_t slot_end[SLOTS];
  seq_t slot_pending_offset[SLOTS];
  count_t slot_count;

  always_comb begin
    slot_count = '0;
    for (int k = 0; k < SLOTS; k++) begin
      slot_valid[k] = u_rob.u_win.slot_valid_q[k];
      slot_rows_left[k] = slot_valid[k] && !u_rob.u_win.slot_empty_q[k];
      slot_num[k] = bag_num(u_rob.u_win.slot_bag_q[k].meta.sample,
                            u_rob.u_win.slot_bag_q[k].feature);
      slot_age[k] = count_t'(ROB_SLOT_W'(u_rob.u_win.ins_ptr_q - ROB_SLOT_W'(k) - ROB_SLOT_W'(1))) +
          count_t'(1);
      slot_room[k] = '0;
      for (int age = 2; age <= SLOTS; age++) begin
        if (count_t'(age) <= slot_age[k]) slot_room[k] += count_t'(ROWS_MAX);
      end
      slot_owners[k] = '0;
      slot_rows[k] = '0;
      slot_next[k] = '0;
      slot_first_tag[k] = '0;
      slot_fmt[k] = FMT_FP32;
      for (int r = 0; r < BAGS; r++) begin
        if (rec_valid[r] && rec_num[r] == slot_num[k]) begin
          slot_owners[k] += count_t'(1);
          slot_rows[k] = count_t'(u_rob_chk.bags_q[r].rows);
          slot_next[k] = count_t'(u_rob_chk.bags_q[r].next);
          slot_first_tag[k] = u_rob_chk.bags_q[r].first_tag;
          slot_fmt[k] = u_rob_chk.bags_q[r].fmt;
        end
      end
      slot_left[k] = count_t'(u_rob.u_win.slot_fetch_left_q[k][7:0]);
      slot_queued[k] = count_t'(u_rob.u_win.slot_row_valid_q[k][0]) +
          count_t'(u_rob.u_win.slot_row_valid_q[k][1]) +
          count_t'(u_rob.u_win.fp_valid_q && u_rob.u_win.fp_slot_q == ROB_SLOT_W'(k));
      slot_in_pipe[k] = count_t'(u_rob.s1_valid_q && s1_num == slot_num[k]) +
          count_t'(u_rob.s2_valid_q && s2_num == slot_num[k]);
      slot_fetched[k] = slot_rows[k] - slot_left[k];
      slot_start[k] = u_rob.u_win.slot_fetch_row_q[k] - SEQ_W'(slot_fetched[k]);
      slot_end[k] = u_rob.u_win.slot_fetch_row_q[k] + SEQ_W'(slot_left[k]);
      slot_pending_offset[k] = u_rob.u_win.slot_fetch_row_q[k] - SEQ_W'(slot_queued[k]) - tail_seq;
      slot_count += count_t'(slot_valid[k]);
    end
  end

  // Generator, checker, issuer and row table
  always_comb begin
    if (rst_n) begin
      assert (u_rob_chk.rows_asked_q == gen_tag_q);
      assert (!gen_rows_q || gen_left_q != '0);
      assert (u_rob_chk.rows_bagged_q == gen_tag_q + 32'(left_rows));
      assert (u_rob_chk.rows_bagged_q == u_rob.u_win.row_sum_q[31:0] + 32'(queued_rows));
      assert (u_rob.u_win.row_sum_q + SEQ_W'(queued_rows) ==
              u_rob.u_win.alloc_row_q + SEQ_W'(u_issue.issue_rob_alloc_valid_q) +
              SEQ_W'(skid_rows) + SEQ_W'(left_rows));
      assert (rec_count == count_t'(bags_out_q) && count_t'(bags_out_q) <= count_t'(BAGS));
      assert (count_t'(bags_out_q) ==
              queued + slot_count + count_t'(s1_bag_end) + count_t'(s2_bag_end));

      // Row requests in the skid buffer
      assert (!u_issue.u_row_skid.skid_in_ready_q || !u_issue.u_row_skid.skid_hold_valid_q);
      assert (!u_issue.u_row_skid.skid_hold_valid_q || u_issue.u_row_skid.skid_out_valid_q);
      if (u_issue.u_row_skid.skid_out_valid_q) begin
        assert (skid_out_row.req.weight == gen_tag_q - 32'(skid_rows) && !skid_out_row.hit);
      end
      if (u_issue.u_row_skid.skid_hold_valid_q) begin
        assert (skid_hold_row.req.weight == gen_tag_q - 32'd1 && !skid_hold_row.hit);
      end
      assert (gen_tag_q == u_rob.u_win.alloc_row_q[31:0] +
              32'(u_issue.issue_rob_alloc_valid_q) + 32'(skid_rows));

      // Allocation message and entry credits
      if (u_issue.issue_rob_alloc_valid_q) begin
        assert (u_issue.issue_rob_alloc_q.weight == u_rob.u_win.alloc_row_q[31:0] &&
                u_issue.issue_rob_alloc_q.entry == u_rob.u_win.alloc_row_q[ROB_ENTRY_W-1:0]);
      end
      assert (u_issue.entry_ptr_q == u_rob.u_win.alloc_row_q[ROB_ENTRY_W-1:0] +
              ROB_ENTRY_W'(u_issue.issue_rob_alloc_valid_q));
      assert (count_t'(u_issue.entry_credit_q) + count_t'(u_rob.rob_issue_free_valid_q) <=
              count_t'(ENTRIES));
      assert (used_issue >= count_t'(u_issue.issue_rob_alloc_valid_q));
      assert (u_rob.tail_q == tail_seq[ROB_ENTRY_W-1:0]);
      assert (used_issue + skid_rows + left_rows >= queued_rows &&
              rows_ahead_count < count_t'(2 * ENTRIES) &&
              rows_ahead == SEQ_W'(rows_ahead_count));

      // Entries in use hold their row. Entries of rows not yet inserted
      // and free entries are not released.
      for (int entry = 0; entry < ENTRIES; entry++) begin
        automatic offset_t offset = offset_t'(ROB_ENTRY_W'(ROB_ENTRY_W'(entry) - u_rob.tail_q));
        if (count_t'(offset) < used_rob) begin
          assert (u_rob.u_win.u_row_table.g_model.ram_mem_q[entry][31:0] ==
                  32'(tail_seq + SEQ_W'(offset)));
        end
        if (count_t'(offset) >= used_rob || offset >= offset_t'(rows_ahead)) begin
          assert (!u_rob.entry_released_q[entry]);
        end
      end

      // Rows of a bag still to be released sit in entries not yet released
      for (int k = 0; k < SLOTS; k++) begin
        for (int row = 0; row < ROWS_MAX; row++) begin
          automatic offset_t offset = offset_t'(slot_pending_offset[k]) + offset_t'(row);
          if (slot_rows_left[k] && count_t'(row) < slot_left[k] + slot_queued[k] &&
              count_t'(offset) < used_rob) begin
            assert (!u_rob.entry_released_q[ROB_ENTRY_W'(u_rob.tail_q + ROB_ENTRY_W'(offset))]);
          end
        end
      end
    end
  end

  // Bag queue
  always_comb begin
    if (rst_n) begin
      assert (count_t'(u_rob.u_win.u_bag_queue.stored_q) <= count_t'(QUEUE_DEPTH) &&
              u_rob.u_win.u_bag_queue.wr_ptr_q == QUEUE_PTR_W'(u_rob.u_win.u_bag_queue.rd_ptr_q +
              QUEUE_PTR_W'(u_rob.u_win.u_bag_queue.stored_q)));
      assert (!u_rob.u_win.u_bag_queue.spill_valid_q || u_rob.u_win.u_bag_queue.head_valid_q);
      assert (!(u_rob.u_win.u_bag_queue.head_valid_q && u_rob.u_win.u_bag_queue.spill_valid_q &&
                u_rob.u_win.u_bag_queue.read_q1));
      for (int i = 0; i < SOURCES; i++) begin
        if (src_valid[i]) begin
          automatic count_t owners = '0;
          assert (src_num[i] == inserted + NUM_W'(src_pos[i]));
          assert (src_bag[i].feature[FEAT_W-1:1] == '0 && src_bag[i].meta.dim == '0 &&
                  src_bag[i].rows <= BAG_LEN_W'(ROWS_MAX));
          for (int r = 0; r < BAGS; r++) begin
            if (rec_valid[r] && rec_num[r] == src_num[i]) begin
              owners += count_t'(1);
              assert (u_rob_chk.bags_q[r].rows == src_bag[i].rows[7:0] &&
                      u_rob_chk.bags_q[r].next == '0 && u_rob_chk.bags_q[r].fmt == src_bag[i].fmt &&
                      u_rob_chk.bags_q[r].first_tag ==
                      u_rob.u_win.row_sum_q[31:0] + 32'(src_rows_before[i]));
            end
          end
          assert (owners == count_t'(1));
        end
      end
    end
  end

  // Window slots
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (slot_valid[k]) begin
          automatic logic rd = u_rob.u_win.slot_row_rd_q[k];
          automatic logic [1:0] row_valid = u_rob.u_win.slot_row_valid_q[k];
          automatic count_t rows_in_queue = count_t'(row_valid[0]) + count_t'(row_valid[1]);

          // Bag, record and pieces
          assert (slot_num[k] == inserted - NUM_W'(slot_age[k]) &&
                  u_rob.u_win.slot_bag_q[k].feature[FEAT_W-1:1] == '0);
          assert (slot_owners[k] == count_t'(1) && slot_fmt[k] == u_rob.u_win.slot_bag_q[k].fmt);
          assert (u_rob.u_win.slot_chunks_q[k] == 1 && u_rob.u_win.slot_pieces_q[k] == 1 &&
                  u_rob.u_win.slot_piece_q[k] == '0);
          assert (u_rob.u_win.slot_empty_q[k] == (slot_rows[k] == '0));
          assert (u_rob.u_win.slot_fetch_left_q[k][BAG_LEN_W-1:8] == '0 &&
                  slot_left[k] <= slot_rows[k]);
          assert (slot_fetched[k] == slot_next[k] + slot_in_pipe[k] + slot_queued[k]);
          assert (slot_start[k][31:0] == slot_first_tag[k]);

          // Bags inserted later hold at most three rows each
          assert (u_rob.u_win.row_sum_q - slot_end[k] <= SEQ_W'(slot_room[k]));

          // Rows of later bags follow the rows of this one
          for (int k2 = 0; k2 < SLOTS; k2++) begin
            if (slot_valid[k2] && slot_age[k2] < slot_age[k]) begin
              assert (slot_start[k2] - slot_end[k] <=
                      SEQ_W'(slot_room[k] - slot_room[k2] - count_t'(ROWS_MAX)));
            end
          end

          if (slot_rows_left[k]) begin
            // First-row flag of the next fetch
            assert (u_rob.u_win.slot_fetch_first_q[k] == (slot_left[k] == slot_rows[k]));

            // Pending rows lie between the tail and the end of the bag
            assert (slot_end[k] - tail_seq <= rows_ahead &&
                    slot_pending_offset[k] <= slot_end[k] - tail_seq);

            // Later bags have no pending row before the end of this one
            for (int k2 = 0; k2 < SLOTS; k2++) begin
              if (slot_rows_left[k2] && slot_age[k2] < slot_age[k]) begin
                assert (slot_end[k] - tail_seq <= slot_pending_offset[k2]);
              end
            end

            // Queued rows sit in allocated entries
            assert (slot_queued[k] == '0 ||
                    u_rob.u_win.slot_fetch_row_q[k] - tail_seq <= SEQ_W'(used_rob));

            // A set allocation flag means the next row is allocated
            assert (!u_rob.u_win.slot_alloc_ok_q[k] ||
                    u_rob.u_win.slot_fetch_row_q[k] - tail_seq < SEQ_W'(used_rob));
          end

          // Rows queued for release, oldest at the read index
          assert (slot_queued[k] <= count_t'(2));
          assert (u_rob.u_win.slot_row_wr_q[k] == (rd ^ rows_in_queue[0]));
          assert (rows_in_queue != count_t'(1) || row_valid[rd]);

          // Queued rows in request order, with their flags
          for (int i = 0; i < 2; i++) begin
            if (count_t'(i) < rows_in_queue) begin
              automatic count_t index = slot_fetched[k] - slot_queued[k] + count_t'(i);
              automatic seq_t seq = u_rob.u_win.slot_fetch_row_q[k] - SEQ_W'(slot_queued[k]) +
                  SEQ_W'(i);
              assert (u_rob.u_win.slot_row_q[k][rd^1'(i)].entry == seq[ROB_ENTRY_W-1:0] &&
                      u_rob.u_win.slot_row_q[k][rd^1'(i)].info.weight == seq[31:0] &&
                      u_rob.u_win.slot_row_q[k][rd^1'(i)].first == (index == '0) &&
                      u_rob.u_win.slot_row_q[k][rd^1'(i)].last == (index + count_t'(1) == slot_rows[k]));
            end
          end
        end
      end

      // Row being fetched
      if (u_rob.u_win.fp_valid_q) begin
        automatic int k = int'(u_rob.u_win.fp_slot_q);
        automatic seq_t seq = u_rob.u_win.slot_fetch_row_q[k] - SEQ_W'(1);
        assert (slot_rows_left[k]);
        assert (u_rob.u_win.fp_entry_q == seq[ROB_ENTRY_W-1:0] &&
                u_rob.u_win.fp_first_q == (slot_fetched[k] == count_t'(1)) &&
                u_rob.u_win.fp_last_q == (slot_left[k] == '0));

        // Row-table word read for it
        assert (u_rob.u_win.u_row_table.g_model.ram_rd_data_q[31:0] == seq[31:0]);
      end
    end
  end

  // Release pipeline
  always_comb begin
    if (rst_n) begin
      for (int stage = 1; stage <= 2; stage++) begin
        automatic logic valid = stage == 1 ? u_rob.s1_valid_q : u_rob.s2_valid_q;
        automatic num_t num = stage == 1 ? s1_num : s2_num;
        automatic logic bag_end = stage == 1 ? s1_bag_end : s2_bag_end;
        automatic logic [FEAT_W-1:0] feature = stage == 1 ? u_rob.s1_piece_q.ctl.feature :
            u_rob.s2_piece_q.ctl.feature;
        automatic fmt_e fmt = stage == 1 ? u_rob.s1_piece_q.ctl.fmt : u_rob.s2_piece_q.ctl.fmt;
        automatic logic empty = stage == 1 ? u_rob.s1_piece_q.ctl.empty :
            u_rob.s2_piece_q.ctl.empty;
        automatic logic first_row = stage == 1 ? u_rob.s1_piece_q.ctl.first_row :
            u_rob.s2_piece_q.ctl.first_row;
        automatic logic last_row = stage == 1 ? u_rob.s1_piece_q.ctl.last_row :
            u_rob.s2_piece_q.ctl.last_row;
        automatic logic last_piece = stage == 1 ? u_rob.s1_piece_q.last_piece :
            u_rob.s2_piece_q.last_piece;
        automatic logic [31:0] weight = stage == 1 ? u_rob.s1_piece_q.ctl.weight :
            u_rob.s2_piece_q.ctl.weight;
        automatic count_t ahead = stage == 1 ? count_t'(u_rob.s2_valid_q && s2_num == s1_num) : '0;
        automatic count_t owners = '0;
        automatic count_t in_window = '0;
        automatic num_t since_insert = inserted - num;
        automatic num_t since_push = pushed - num;

        if (valid) begin
          assert (feature[FEAT_W-1:1] == '0 && last_piece);
          for (int r = 0; r < BAGS; r++) begin
            if (rec_valid[r] && rec_num[r] == num) begin
              automatic count_t index = count_t'(u_rob_chk.bags_q[r].next) + ahead;
              owners += count_t'(1);
              assert (u_rob_chk.bags_q[r].fmt == fmt &&
                      empty == (u_rob_chk.bags_q[r].rows == '0));
              if (!empty) begin
                assert (weight == u_rob_chk.bags_q[r].first_tag + 32'(index) &&
                        first_row == (index == '0) &&
                        last_row == (index + count_t'(1) == count_t'(u_rob_chk.bags_q[r].rows)));
              end
            end
          end
          assert (owners == count_t'(1));
          for (int k = 0; k < SLOTS; k++) begin
            if (slot_valid[k] && slot_num[k] == num) in_window += count_t'(1);
          end

          // A bag whose last piece has left the window is a few bags old
          if (bag_end) begin
            assert (in_window == '0 && since_insert >= NUM_W'(1) && since_insert <= since_push &&
                    since_push <= NUM_W'(bags_out_q) + NUM_W'(3 + stage));
          end else begin
            assert (in_window == count_t'(1) || (stage == 2 && s1_bag_end && s1_num == num));
          end
        end
      end
      assert (!(s1_bag_end && s2_bag_end && s1_num == s2_num));

      // Every record is a bag in one of the places above, once
      for (int r = 0; r < BAGS; r++) begin
        if (rec_valid[r]) begin
          automatic logic found = (s1_bag_end && s1_num == rec_num[r]) ||
              (s2_bag_end && s2_num == rec_num[r]);
          assert (u_rob_chk.bags_q[r].feature[FEAT_W-1:1] == '0 &&
                  u_rob_chk.bags_q[r].rows <= 8'(ROWS_MAX) &&
                  (u_rob_chk.bags_q[r].next < u_rob_chk.bags_q[r].rows ||
                   (u_rob_chk.bags_q[r].rows == '0 && u_rob_chk.bags_q[r].next == '0)));
          for (int k = 0; k < SLOTS; k++) begin
            if (slot_valid[k] && slot_num[k] == rec_num[r]) found = 1'b1;
          end
          for (int i = 0; i < SOURCES; i++) begin
            if (src_valid[i] && src_num[i] == rec_num[r]) found = 1'b1;
          end

          // Each record is found in the pipeline, a slot or the queue
          assert (found);

          // No two records hold the same bag
          for (int r2 = 0; r2 < r; r2++) begin
            if (rec_valid[r2]) assert (rec_num[r2] != rec_num[r]);
          end
        end
      end
    end
  end

  fml_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
