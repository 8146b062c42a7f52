// Hot-row cache proof harness

module fml_hot_top
  import fsh_pkg::*;
#(
    parameter int HOT_SETS  = 4,
    parameter int HOT_WAYS  = 2,
    parameter int HOT_BEATS = 16,
    parameter int D_MAX     = 32
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the command processor
    input logic                         any_job,
    input hotjob_t                      any_job_data,
    input logic                         any_inject_arm,
    input hot_inject_t                  any_inject,
    input logic        [HOT_COUNTERS-1:0] any_count_clear,

    // Free choices of the index fetch and the issuer
    input logic    any_row,
    input rowreq_t any_row_data,
    input logic    any_issue_ready,

    // Free choices of the memory
    input logic   any_creq_ready,
    input logic   any_resp,
    input cresp_t any_resp_data
);

  localparam int TAGS = 2 ** CTRL_TAG_W;
  localparam int LEFT_W = $clog2(CTRL_MAX_BEATS + 1);

  logic idx_hot_row_valid;
  logic hot_idx_row_ready;
  rowreq_t idx_hot_row;
  logic hot_issue_row_valid;
  hotreq_t hot_issue_row;
  logic cmd_hot_job_valid;
  logic hot_cmd_job_ready;
  logic hot_cmd_end_valid;
  logic hot_cmd_creq_valid;
  creq_t hot_cmd_creq;
  logic rob_ctl_resp_valid;
  cresp_t rob_ctl_resp;

  // A job starts only when every row request has left the cache, and no
  // row request enters from its start to its end
  logic job_busy_q;
  logic [3:0] rows_in_q;
  logic row_held_q;
  rowreq_t row_held_data_q;
  logic row_take;
  logic row_leave;

  assign cmd_hot_job_valid = rst_n && any_job && hot_cmd_job_ready && !job_busy_q && !row_held_q &&
      rows_in_q == '0;

`ifdef FML_NO_ROWS
  assign idx_hot_row_valid = 1'b0;
`else
  assign idx_hot_row_valid = rst_n && (row_held_q || (any_row && !job_busy_q && !cmd_hot_job_valid));
`endif
  assign idx_hot_row = row_held_q ? row_held_data_q : any_row_data;
  assign row_take = idx_hot_row_valid && hot_idx_row_ready;
  assign row_leave = hot_issue_row_valid && any_issue_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_busy_q <= 1'b0;
      rows_in_q  <= '0;
      row_held_q <= 1'b0;
    end else begin
      if (cmd_hot_job_valid) begin
        job_busy_q <= 1'b1;
      end else if (hot_cmd_end_valid) begin
        job_busy_q <= 1'b0;
      end
      rows_in_q  <= rows_in_q + 4'(row_take) - 4'(row_leave);
      row_held_q <= idx_hot_row_valid && !hot_idx_row_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!row_held_q) begin
      row_held_data_q <= any_row_data;
    end
  end

  // Control reads

  // Beats of a tag return in order, only while it is outstanding, with
  // RLAST on the last one. Responses of other requesters pass at any time.
  logic [TAGS-1:0] live_q;
  logic [TAGS-1:0][LEFT_W-1:0] left_q;
  logic resp_cmd;

  assign resp_cmd = any_resp_data.requester == CREQ_CMD;
  assign rob_ctl_resp_valid = rst_n && any_resp && (!resp_cmd || live_q[any_resp_data.tag]);

  always_comb begin
    rob_ctl_resp = any_resp_data;
    if (resp_cmd) begin
      rob_ctl_resp.last = left_q[any_resp_data.tag] == LEFT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      left_q <= '0;
    end else begin
      if (rob_ctl_resp_valid && resp_cmd) begin
        left_q[rob_ctl_resp.tag] <= left_q[rob_ctl_resp.tag] - LEFT_W'(1);
        if (rob_ctl_resp.last) begin
          live_q[rob_ctl_resp.tag] <= 1'b0;
        end
      end
      if (hot_cmd_creq_valid && any_creq_ready) begin
        live_q[hot_cmd_creq.tag] <= 1'b1;
        left_q[hot_cmd_creq.tag] <= LEFT_W'(hot_cmd_creq.len) + LEFT_W'(1);
      end
    end
  end

  // Interface rules of the command processor
  always_comb begin
    if (rst_n) begin
      assume (any_job_data.kind != 2'd3);
      assume (any_job_data.kind == HOT_JOB_UNPIN_ALL || any_job_data.count != '0);
      assume (any_job_data.list_addr[5:0] == '0);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fsh_hot #(
      .HOT_SETS (HOT_SETS),
      .HOT_WAYS (HOT_WAYS),
      .HOT_BEATS(HOT_BEATS),
      .D_MAX    (D_MAX)
  ) u_hot (
      .clk                (clk),
      .rst_n              (rst_n),
      .idx_hot_row_valid  (idx_hot_row_valid),
      .hot_idx_row_ready  (hot_idx_row_ready),
      .idx_hot_row        (idx_hot_row),
      .hot_issue_row_valid(hot_issue_row_valid),
      .issue_hot_row_ready(any_issue_ready),
      .hot_issue_row      (hot_issue_row),
      .rob_hot_rd_en      ('0),
      .rob_hot_rd_addr    ('0),
      .rob_hot_rd_check   ('0),
      .hot_rob_rd_data    (),
      .hot_rob_rd_ue      (),
      .grad_hot_upd_valid (1'b0),
      .grad_hot_upd       ('0),
      .cmd_hot_job_valid  (cmd_hot_job_valid),
      .hot_cmd_job_ready  (hot_cmd_job_ready),
      .cmd_hot_job        (any_job_data),
      .hot_cmd_end_valid  (hot_cmd_end_valid),
      .hot_cmd_end        (),
      .hot_cmd_creq_valid (hot_cmd_creq_valid),
      .cmd_hot_creq_ready (any_creq_ready),
      .hot_cmd_creq       (hot_cmd_creq),
      .rob_ctl_resp_valid (rob_ctl_resp_valid),
      .rob_ctl_resp       (rob_ctl_resp),
      .hot_cmd_count      (),
      .cmd_hot_count_clear(any_count_clear),
      .cmd_hot_inject_arm (any_inject_arm),
      .cmd_hot_inject     (any_inject),
      .hot_cmd_inject_done()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Tag store and data store ports, which every version of the fill engine drives
  fml_hot_chk #(
      .HOT_SETS (HOT_SETS),
      .HOT_WAYS (HOT_WAYS),
      .HOT_BEATS(HOT_BEATS)
  ) u_chk (
      .clk                (clk),
      .rst_n              (rst_n),
      .hot_issue_row_valid(hot_issue_row_valid),
      .hot_issue_row      (hot_issue_row),
      .tag_wr_en          (u_hot.u_tags.tag_wr_en),
      .tag_wr_set         (u_hot.u_tags.tag_wr_set),
      .tag_wr_way         (u_hot.u_tags.tag_wr_way),
      .tag_wr_tag         (u_hot.u_tags.tag_wr_tag),
      .alloc_en           (u_hot.u_tags.alloc_en),
      .alloc_set          (u_hot.u_tags.alloc_set),
      .alloc_way          (u_hot.u_tags.alloc_way),
      .done_en            (u_hot.u_tags.done_en),
      .done_ok            (u_hot.u_tags.done_ok),
      .done_set           (u_hot.u_tags.done_set),
      .done_way           (u_hot.u_tags.done_way),
      .unpin_en           (u_hot.u_tags.unpin_en),
      .unpin_set          (u_hot.u_tags.unpin_set),
      .unpin_ways         (u_hot.u_tags.unpin_ways),
      .clear_all          (u_hot.u_tags.clear_all),
      .inject_arm         (u_hot.u_tags.inject_arm),
      .inject             (u_hot.u_tags.inject),
      .tags_valid         (u_hot.u_tags.valid_q),
      .tags_busy          (u_hot.u_tags.busy_q),
      .data_wr_en         (u_hot.u_data.wr_en),
      .data_wr_beat       (u_hot.u_data.wr_beat)
  );

  // The fill engine changes the tag store only within a job
  logic fill_update;

  assign fill_update = u_hot.fill_active || u_hot.u_tags.tag_wr_en || u_hot.u_tags.side_wr_en ||
      u_hot.u_tags.alloc_en || u_hot.u_tags.done_en || u_hot.u_tags.unpin_en ||
      u_hot.u_tags.clear_all;

  always_comb begin
    if (rst_n) begin
      a_hot_update_in_job : assert (!fill_update || job_busy_q);
    end
  end

  // Keep the write-update idle, because its port is tied off here and the
  // induction would otherwise start from a row update in flight
  always_comb begin
    if (rst_n) begin
      a_hot_upd_idle :
      assert (!u_hot.u_upd.u1_valid_q && !u_hot.u_upd.u2_valid_q && !u_hot.u_upd.u3_write_q &&
              !u_hot.u_upd.u3_count_q);
    end
  end

`ifdef FML_FILL_FREE
  // Invariants that make the induction close, with the fill engine's
  // outputs to the tag store cut free
  localparam int FIFO_DEPTH = 6;
  localparam int SET_W = $clog2(HOT_SETS);

  typedef struct packed {
    logic [HOT_TAG_ADDR_W-1:0] addr;
    fmt_e                      fmt;
    logic [DIM_W-1:0]          dim;
  } row_key_t;

  function automatic logic [SET_W-1:0] set_of(logic [ADDR_W-1:0] addr);
    return SET_W'(hot_set_fold(addr[ADDR_W-1:4], SET_W));
  endfunction

  // A valid entry of the request's set holds its row at this beat
  function automatic logic held(rowreq_t req, logic [HOT_BEAT_W-1:0] beat);
    held = 1'b0;
    for (int way = 0; way < HOT_WAYS; way++) begin
      if (u_chk.valid_q[set_of(req.addr)][way] &&
          u_chk.key_q[set_of(req.addr)][way] ==
          row_key_t'{addr: req.addr[ADDR_W-1:4], fmt: req.fmt, dim: req.dim} &&
          u_chk.first_q[set_of(req.addr)][way] == beat) begin
        held = 1'b1;
      end
    end
  endfunction

  logic [HOT_SETS-1:0][HOT_WAYS-1:0][$bits(hot_tag_t)-1:0] tag_word;
  logic [HOT_WAYS-1:0][$bits(hot_tag_t)-1:0] tag_read;

  for (genvar way = 0; way < HOT_WAYS; way++) begin : g_way
    for (genvar set = 0; set < HOT_SETS; set++) begin : g_set
      assign tag_word[set][way] = u_hot.u_tags.g_way[way].u_tag_ram.g_model.ram_mem_q[set];
    end
    assign tag_read[way] = u_hot.u_tags.g_way[way].u_tag_ram.g_model.ram_rdata_q;
  end

  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  logic [2:0] level;
  logic [2:0] rd_ptr;
  hotreq_t [FIFO_DEPTH-1:0] queued;

  assign level  = u_hot.u_lookup.u_out_fifo.fifo_level_q;
  assign rd_ptr = u_hot.u_lookup.u_out_fifo.fifo_rd_ptr_q;
  assign queued = u_hot.u_lookup.u_out_fifo.fifo_mem_q;

  always_comb begin
    if (rst_n) begin
      // No tag flips, and no request is inside the cache during a job
      assume (!(any_inject_arm && any_inject.target == HOT_INJ_TAG));
      assert (!job_busy_q || (rows_in_q == '0 && !row_held_q));
      assert (int'(rows_in_q) == int'(u_hot.u_lookup.s1_valid_q) + int'(u_hot.u_lookup.s2_valid_q) +
              int'(u_hot.u_lookup.s3_valid_q) + int'(level));
      assert (4'(u_hot.u_lookup.credits_used_q) == rows_in_q && int'(rows_in_q) <= FIFO_DEPTH);
      if (settled_q) begin
        assert (u_hot.u_lookup.in_ready_q == (int'(rows_in_q) != FIFO_DEPTH) &&
                u_hot.u_lookup.u_out_fifo.fifo_push_ready_q == (int'(level) != FIFO_DEPTH));
      end else begin
        assert (rows_in_q == '0 && !u_hot.u_lookup.in_ready_q);
      end

      // Output FIFO
      assert (int'(level) <= FIFO_DEPTH && int'(rd_ptr) < FIFO_DEPTH &&
              int'(u_hot.u_lookup.u_out_fifo.fifo_wr_ptr_q) == (int'(rd_ptr) + int'(level)) % FIFO_DEPTH &&
              u_hot.u_lookup.u_out_fifo.fifo_pop_valid_q == (level != '0) &&
              (!u_hot.u_lookup.u_out_fifo.fifo_push_ready_q || int'(level) != FIFO_DEPTH));
      for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
        if ((slot - int'(rd_ptr) + FIFO_DEPTH) % FIFO_DEPTH < int'(level) && queued[slot].hit) begin
          assert (queued[slot].req.hot_lookup && !queued[slot].req.poison &&
                  held(queued[slot].req, queued[slot].beat));
        end
      end

      // Lookup stages
      if (u_hot.u_lookup.s1_look_q) begin
        assert (u_hot.u_lookup.s1_valid_q && u_hot.u_lookup.s1_req_q.hot_lookup &&
                !u_hot.u_lookup.s1_req_q.poison &&
                u_hot.u_lookup.s1_set_q == set_of(u_hot.u_lookup.s1_req_q.addr));
      end
      if (u_hot.u_lookup.s2_look_q) begin
        assert (u_hot.u_lookup.s2_valid_q && u_hot.u_lookup.s2_req_q.hot_lookup &&
                !u_hot.u_lookup.s2_req_q.poison &&
                u_hot.u_tags.rd_valid_q == u_hot.u_tags.valid_q[set_of(u_hot.u_lookup.s2_req_q.addr)]);
        for (int way = 0; way < HOT_WAYS; way++) begin
          assert (tag_read[way] == tag_word[set_of(u_hot.u_lookup.s2_req_q.addr)][way]);
        end
      end
      if (u_hot.u_lookup.s3_hit_q) begin
        assert (u_hot.u_lookup.s3_valid_q && u_hot.u_lookup.s3_req_q.hot_lookup &&
                !u_hot.u_lookup.s3_req_q.poison &&
                held(u_hot.u_lookup.s3_req_q, u_hot.u_lookup.s3_beat_q));
      end

      // Tag store
      assert (u_hot.u_tags.valid_q == u_chk.valid_q && u_chk.flipped_q == '0);
      for (int set = 0; set < HOT_SETS; set++) begin
        for (int way = 0; way < HOT_WAYS; way++) begin
          if (u_chk.valid_q[set][way] || u_hot.u_tags.busy_q[set][way]) begin
            assert (^tag_word[set][way] == 1'b0 &&
                    tag_word[set][way][$bits(hot_tag_t)-2:0] ==
                    {u_chk.first_q[set][way], u_chk.key_q[set][way].dim, u_chk.key_q[set][way].fmt,
                     u_chk.key_q[set][way].addr});
            for (int other = way + 1; other < HOT_WAYS; other++) begin
              if (u_chk.valid_q[set][other] || u_hot.u_tags.busy_q[set][other]) begin
                assert (u_chk.key_q[set][way] != u_chk.key_q[set][other]);
              end
            end
          end
        end
      end
    end
  end
`endif

`ifdef FML_NO_ROWS
  // Invariants that tie the fill engine checker's view to this harness, the
  // tag RAMs and the records of fml_hot_chk, so that the induction closes
  typedef struct packed {
    logic [HOT_TAG_ADDR_W-1:0] addr;
    fmt_e                      fmt;
    logic [DIM_W-1:0]          dim;
  } entry_key_t;

  // Beats a row occupies, rounded up to even, as fml_hot_chk counts them
  function automatic int span_of(entry_key_t key);
    int elements;
    int size;
    int beats;
    elements = (int'(key.dim) + 1) * 16;
    case (key.fmt)
      FMT_FP32: size = 4 * elements;
      FMT_FP16, FMT_BF16: size = 2 * elements;
      FMT_INT8: size = elements + 8;
      FMT_INT4: size = elements / 2 + 8;
      default: size = elements;
    endcase
    beats = (int'(key.addr[1:0]) * 16 + size + 63) / 64;
    return beats + beats % 2;
  endfunction

  localparam int ROW_SLOTS = fsh_hot_fill_pkg::ROW_SLOTS;

  // Entry written for the way of a slot
  function automatic entry_key_t fill_key(int slot);
    return u_chk.key_q[u_hot.u_fsh_hot_fill_chk.slots[slot].set][u_hot.u_fsh_hot_fill_chk.slots[slot].way];
  endfunction

  function automatic logic [HOT_BEAT_W-1:0] fill_first(int slot);
    return u_chk.first_q[u_hot.u_fsh_hot_fill_chk.slots[slot].set][u_hot.u_fsh_hot_fill_chk.slots[slot].way];
  endfunction
  localparam int TAG_BITS = $bits(hot_tag_t);

  logic [HOT_SETS-1:0][HOT_WAYS-1:0][TAG_BITS-1:0] fill_tag_word;
  logic [HOT_WAYS-1:0][TAG_BITS-1:0] fill_tag_read;
  logic [HOT_SETS-1:0][HOT_WAYS-1:0] fill_taken;
  logic [1:0] fill_entry_state;
  logic fill_entry_checked;
  hot_tag_t fill_pending_tag;

  for (genvar way = 0; way < HOT_WAYS; way++) begin : g_fill_way
    for (genvar set = 0; set < HOT_SETS; set++) begin : g_set
      assign fill_tag_word[set][way] = u_hot.u_tags.g_way[way].u_tag_ram.g_model.ram_mem_q[set];
    end
    assign fill_tag_read[way] = u_hot.u_tags.g_way[way].u_tag_ram.g_model.ram_rdata_q;
  end

  assign fill_taken = u_hot.u_tags.valid_q | u_hot.u_tags.busy_q;
  assign fill_entry_state = u_hot.u_fill.u_entry.ent_state_q;
  assign fill_entry_checked = u_hot.u_fill.kind_q == HOT_JOB_PIN &&
      u_hot.u_fill.u_entry.ent_q.err == ERR_NONE && fill_entry_state[1];
  assign fill_pending_tag = u_hot.u_fill.u_entry.tag_wr_tag_q;

  logic glue_left_ok;
  logic glue_tag_ok;
  logic glue_read_ok;
  logic glue_slot_ok;

  always_comb begin
    // The harness memory has the beats the checker counts as outstanding
    glue_left_ok = 1'b1;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (live_q[tag]) begin
        glue_left_ok &= int'(left_q[tag]) == int'(u_hot.u_fsh_hot_fill_chk.remaining_q[tag]);
      end
    end

    // Taken ways hold the entry written, unless a flip was injected into it
    glue_tag_ok = 1'b1;
    for (int set = 0; set < HOT_SETS; set++) begin
      for (int way = 0; way < HOT_WAYS; way++) begin
        if (fill_taken[set][way] && !u_chk.flipped_q[set][way]) begin
          glue_tag_ok &= fill_tag_word[set][way][TAG_BITS-2:0] ==
              {u_chk.first_q[set][way], u_chk.key_q[set][way].dim, u_chk.key_q[set][way].fmt,
               u_chk.key_q[set][way].addr};
        end
      end
    end

    // An entry that compares or acts holds the set it read
    glue_read_ok = 1'b1;
    if (fill_entry_checked) begin
      for (int way = 0; way < HOT_WAYS; way++) begin
        glue_read_ok &= fill_tag_read[way] == fill_tag_word[u_hot.u_fill.u_entry.ent_set_q][way];
      end
    end

    // A live slot holds the beats of the entry written for its way
    glue_slot_ok = 1'b1;
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      if (u_hot.u_fsh_hot_fill_chk.slot_live[slot]) begin
        if (u_hot.u_fsh_hot_fill_chk.slot_pending[slot]) begin
          glue_slot_ok &= span_of('{addr: fill_pending_tag.addr, fmt: fill_pending_tag.fmt,
                                    dim: fill_pending_tag.dim}) ==
              int'(u_hot.u_fsh_hot_fill_chk.slots[slot].beats);
        end else begin
          glue_slot_ok &= fill_first(slot) == u_hot.u_fsh_hot_fill_chk.slots[slot].first &&
              span_of(fill_key(slot)) == int'(u_hot.u_fsh_hot_fill_chk.slots[slot].beats);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // The job flag of the harness follows the fill engine
      a_fill_glue_job : assert (job_busy_q == u_hot.fill_active);
      a_fill_glue_reads : assert (live_q == u_hot.u_fsh_hot_fill_chk.outstanding_q && glue_left_ok);
      a_fill_glue_tag : assert (glue_tag_ok);
      a_fill_glue_read : assert (glue_read_ok);
      a_fill_glue_slot : assert (glue_slot_ok);

      // A completion freezes the beats its slot held
      if (u_hot.u_tags.done_en) begin
        a_fill_glue_done : assert (
            u_chk.first_q[u_hot.u_tags.done_set][u_hot.u_tags.done_way] ==
            u_hot.u_fsh_hot_fill_chk.done_first_q &&
            span_of(u_chk.key_q[u_hot.u_tags.done_set][u_hot.u_tags.done_way]) ==
            int'(u_hot.u_fsh_hot_fill_chk.done_beats_q));
      end
      a_fill_glue_frozen : assert ((u_chk.frozen_q & ~u_hot.u_fsh_hot_fill_chk.beat_done_q) == '0);
    end
  end
`endif

  // Events the bound must reach
  always_comb begin
    if (rst_n) begin
      c_hot_valid : cover (u_chk.valid_q != '0);
      c_hot_write_later : cover (u_hot.u_data.wr_en && u_chk.frozen_q != '0);
`ifndef FML_NO_ROWS
      c_hot_hit : cover (hot_issue_row_valid && hot_issue_row.hit);
`endif
    end
  end

  fml_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

endmodule
