// Index fetch checker

module fsh_idx_chk
  import fsh_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          cmd_idx_job_valid,
    input logic          idx_cmd_job_ready,
    input job_t          cmd_idx_job,
    input logic          cmd_idx_table_we,
    input logic          cmd_idx_table_half,
    input logic    [1:0] idx_cmd_half_free,
    input logic    [2:0] idx_issue_creq_valid,
    input logic    [2:0] issue_idx_creq_ready,
    input creq_t         idx_issue_creq      [3],
    input logic          rob_ctl_resp_valid,
    input cresp_t        rob_ctl_resp,
    input logic          idx_issue_row_valid,
    input logic          issue_idx_row_ready,
    input rowreq_t       idx_issue_row,
    input logic          idx_rob_bag_valid,
    input logic          rob_idx_bag_ready,
    input bag_t          idx_rob_bag,
    input logic          idx_grad_bag_valid,
    input logic          grad_idx_bag_ready,
    input bag_t          idx_grad_bag,
    input logic          idx_grad_row_valid,
    input logic          grad_idx_row_ready,
    input rowreq_t       idx_grad_row,
    input logic          walk_bag_valid,
    input logic          walk_low_err,
    input logic          walk_high_err,
    input logic          walk_out_of_range,
    input logic          walk_decreasing
);

  localparam int TAGS = 2 ** CTRL_TAG_W;
  localparam logic [CTRL_REQ_W-1:0] REQ_CODE[3] = '{CREQ_OFFSETS, CREQ_INDICES, CREQ_WEIGHTS};

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // Quiet outputs during reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |->
      !idx_cmd_job_ready && (idx_issue_creq_valid == '0) && !idx_issue_row_valid &&
      !idx_rob_bag_valid && !idx_grad_bag_valid && !idx_grad_row_valid)
  else $error("fsh_idx_chk: valid or ready set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Outputs held until taken
  a_row_hold :
  assert property (idx_issue_row_valid && !issue_idx_row_ready |=> idx_issue_row_valid && $stable(
      idx_issue_row
  ))
  else $error("fsh_idx_chk: row request changed while stalled");

  a_bag_hold :
  assert property (idx_rob_bag_valid && !rob_idx_bag_ready |=> idx_rob_bag_valid && $stable(
      idx_rob_bag
  ))
  else $error("fsh_idx_chk: bag token changed while stalled");

  for (genvar c = 0; c < 3; c++) begin : g_creq
    creq_t creq;
    creq_t creq_q;
    logic  stall_q;

    assign creq = idx_issue_creq[c];

    // Compare against a registered copy, because $stable of an array element is unreliable here
    always_ff @(posedge clk) begin
      creq_q  <= creq;
      stall_q <= rst_n & idx_issue_creq_valid[c] & ~issue_idx_creq_ready[c];
    end

    a_creq_hold :
    assert property (stall_q |-> idx_issue_creq_valid[c] && (creq == creq_q))
    else $error("fsh_idx_chk: control read %0d changed while stalled", c);

    // Aligned, at most 16 beats, inside one 4 KB page
    a_creq_shape :
    assert property (idx_issue_creq_valid[c] |->
        (creq.addr[5:0] == '0) &&
        (creq.len < AXI_LEN_W'(CTRL_MAX_BEATS)) &&
        ({1'b0, creq.addr[11:6]} + 7'(creq.len) < 7'd64))
    else
      $error(
          "fsh_idx_chk: control read %0d at %h of %0d beats is malformed",
          c,
          creq.addr,
          creq.len + 1
      );

    // A tag is live from its read to its last beat
    logic [TAGS-1:0] tag_live_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_live_q <= '0;
      end else begin
        for (int t = 0; t < TAGS; t++) begin
          if (idx_issue_creq_valid[c] && issue_idx_creq_ready[c] &&
              (creq.tag == CTRL_TAG_W'(t))) begin
            tag_live_q[t] <= 1'b1;
          end else if (rob_ctl_resp_valid && (rob_ctl_resp.requester == REQ_CODE[c]) &&
                       rob_ctl_resp.last && (rob_ctl_resp.tag == CTRL_TAG_W'(t))) begin
            tag_live_q[t] <= 1'b0;
          end
        end
      end
    end

    a_tag_fresh :
    assert property (idx_issue_creq_valid[c] && issue_idx_creq_ready[c] |-> !tag_live_q[creq.tag])
    else $error("fsh_idx_chk: control read %0d reuses live tag %0d", c, creq.tag);

    a_resp_live :
    assert property (rob_ctl_resp_valid && (rob_ctl_resp.requester == REQ_CODE[c]) |->
        tag_live_q[rob_ctl_resp.tag])
    else
      $error(
          "fsh_idx_chk: response for idle tag %0d of requester %0d", rob_ctl_resp.tag, REQ_CODE[c]
      );
  end

  // Row request fields
  a_row_beats :
  assert property (idx_issue_row_valid |->
      (idx_issue_row.beats != '0) && (idx_issue_row.beats <= ROW_BEATS_W'(ROW_BEATS_MAX)) &&
      (idx_issue_row.addr[3:0] == '0))
  else
    $error("fsh_idx_chk: row request of %0d beats at %h", idx_issue_row.beats, idx_issue_row.addr);

  a_row_scale :
  assert property (idx_issue_row_valid && idx_issue_row.sb_en |->
      idx_issue_row.sb_beat < idx_issue_row.beats)
  else
    $error(
        "fsh_idx_chk: scale beat %0d outside a row of %0d beats",
        idx_issue_row.sb_beat,
        idx_issue_row.beats
    );

  a_row_poison :
  assert property (idx_issue_row_valid |->
      idx_issue_row.poison ?
      ((idx_issue_row.err == ERR_IDX_RANGE) || (idx_issue_row.err == ERR_RD)) :
      (idx_issue_row.err == ERR_NONE))
  else
    $error("fsh_idx_chk: row poison %0d with error %0d", idx_issue_row.poison, idx_issue_row.err);

  // Bag token fields
  a_bag_poison :
  assert property (idx_rob_bag_valid |->
      idx_rob_bag.poison ? ((idx_rob_bag.rows == '0) &&
      ((idx_rob_bag.err == ERR_OFFSET) || (idx_rob_bag.err == ERR_RD))) :
      (idx_rob_bag.err == ERR_NONE))
  else
    $error(
        "fsh_idx_chk: bag poison %0d with error %0d and %0d rows",
        idx_rob_bag.poison,
        idx_rob_bag.err,
        idx_rob_bag.rows
    );

  a_bag_fields :
  assert property (idx_rob_bag_valid |->
      (idx_rob_bag.meta.serial == '0) && (idx_rob_bag.feature <= idx_rob_bag.meta.last_feature))
  else
    $error(
        "fsh_idx_chk: bag serial %0d feature %0d of %0d",
        idx_rob_bag.meta.serial,
        idx_rob_bag.feature,
        idx_rob_bag.meta.last_feature
    );

  a_bag_dense :
  assert property (idx_rob_bag_valid && (idx_rob_bag.feature == '0) |->
      (idx_rob_bag.rows == BAG_LEN_W'(1)) && (idx_rob_bag.mode == MODE_SUM) &&
      !idx_rob_bag.poison)
  else $error("fsh_idx_chk: dense bag with %0d rows", idx_rob_bag.rows);

  // Backward outputs
  a_grad_row_hold :
  assert property (idx_grad_row_valid && !grad_idx_row_ready |=> idx_grad_row_valid && $stable(
      idx_grad_row
  ))
  else $error("fsh_idx_chk: backward row request changed while stalled");

  a_grad_bag_hold :
  assert property (idx_grad_bag_valid && !grad_idx_bag_ready |=> idx_grad_bag_valid && $stable(
      idx_grad_bag
  ))
  else $error("fsh_idx_chk: backward bag token changed while stalled");

  a_grad_row_shape :
  assert property (idx_grad_row_valid |->
      (idx_grad_row.addr[BEAT_OFFSET_W-1:0] == '0) && (idx_grad_row.fmt == FMT_FP32) &&
      (idx_grad_row.beats == ROW_BEATS_W'(idx_grad_row.dim) + ROW_BEATS_W'(1)) &&
      !idx_grad_row.sb_en && !idx_grad_row.hot_lookup)
  else
    $error(
        "fsh_idx_chk: backward row request of %0d beats at %h",
        idx_grad_row.beats,
        idx_grad_row.addr
    );

  a_grad_row_poison :
  assert property (idx_grad_row_valid |->
      idx_grad_row.poison ?
      ((idx_grad_row.err == ERR_IDX_RANGE) || (idx_grad_row.err == ERR_RD)) :
      (idx_grad_row.err == ERR_NONE))
  else
    $error(
        "fsh_idx_chk: backward row poison %0d with error %0d", idx_grad_row.poison, idx_grad_row.err
    );

  a_grad_bag_fields :
  assert property (idx_grad_bag_valid |->
      (idx_grad_bag.feature != '0) && (idx_grad_bag.feature <= idx_grad_bag.meta.last_feature) &&
      (idx_grad_bag.fmt == FMT_FP32) && (idx_grad_bag.meta.serial == '0) &&
      (idx_grad_bag.poison ? ((idx_grad_bag.rows == '0) &&
      ((idx_grad_bag.err == ERR_OFFSET) || (idx_grad_bag.err == ERR_RD))) :
      (idx_grad_bag.err == ERR_NONE)))
  else
    $error(
        "fsh_idx_chk: backward bag feature %0d of %0d, poison %0d, error %0d",
        idx_grad_bag.feature,
        idx_grad_bag.meta.last_feature,
        idx_grad_bag.poison,
        idx_grad_bag.err
    );

  // Gather and backward jobs never share the unit
  a_one_kind :
  assert property (!((idx_grad_bag_valid || idx_grad_row_valid) &&
                     (idx_rob_bag_valid || idx_issue_row_valid)))
  else $error("fsh_idx_chk: gather and backward outputs valid together");

  // Jobs come only for a free half, and never rejected
  a_job_half :
  assert property (cmd_idx_job_valid && idx_cmd_job_ready |->
      idx_cmd_half_free[cmd_idx_job.table_half] && !cmd_idx_job.rejected)
  else $error("fsh_idx_chk: job for busy half %0d or rejected", cmd_idx_job.table_half);

  a_job_hold :
  assert property (cmd_idx_job_valid && !idx_cmd_job_ready |=> cmd_idx_job_valid && $stable(
      cmd_idx_job
  ))
  else $error("fsh_idx_chk: job token changed while stalled");

  a_table_write_half :
  assert property (cmd_idx_table_we |-> idx_cmd_half_free[cmd_idx_table_half])
  else $error("fsh_idx_chk: table write into busy half %0d", cmd_idx_table_half);

  a_half_taken :
  assert property (cmd_idx_job_valid && idx_cmd_job_ready |=> !idx_cmd_half_free[$past(
      cmd_idx_job.table_half
  )])
  else $error("fsh_idx_chk: half still free after its job token");

  // Cover points
  logic walk_clean;

  assign walk_clean = walk_bag_valid && !walk_low_err && !walk_high_err;

  c_idx_offset_decreasing :
  cover property (walk_clean && !walk_out_of_range && walk_decreasing);

  c_idx_offset_out_of_range :
  cover property (walk_clean && walk_out_of_range);

  c_idx_offset_rd_err :
  cover property (walk_bag_valid && (walk_low_err || walk_high_err));

  c_idx_grad_empty_bag :
  cover property (idx_grad_bag_valid && grad_idx_bag_ready && idx_grad_bag.rows == '0 &&
                  !idx_grad_bag.poison);

  c_idx_empty_bag :
  cover property (idx_rob_bag_valid && rob_idx_bag_ready && idx_rob_bag.rows == '0 &&
                  !idx_rob_bag.poison);

endmodule

bind fsh_idx fsh_idx_chk u_fsh_idx_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmd_idx_job_valid   (cmd_idx_job_valid),
    .idx_cmd_job_ready   (idx_cmd_job_ready),
    .cmd_idx_job         (cmd_idx_job),
    .cmd_idx_table_we    (cmd_idx_table_we),
    .cmd_idx_table_half  (cmd_idx_table_half),
    .idx_cmd_half_free   (idx_cmd_half_free),
    .idx_issue_creq_valid(idx_issue_creq_valid),
    .issue_idx_creq_ready(issue_idx_creq_ready),
    .idx_issue_creq      (idx_issue_creq),
    .rob_ctl_resp_valid  (rob_ctl_resp_valid),
    .rob_ctl_resp        (rob_ctl_resp),
    .idx_issue_row_valid (idx_issue_row_valid),
    .issue_idx_row_ready (issue_idx_row_ready),
    .idx_issue_row       (idx_issue_row),
    .idx_rob_bag_valid   (idx_rob_bag_valid),
    .rob_idx_bag_ready   (rob_idx_bag_ready),
    .idx_rob_bag         (idx_rob_bag),
    .idx_grad_bag_valid  (idx_grad_bag_valid),
    .grad_idx_bag_ready  (grad_idx_bag_ready),
    .idx_grad_bag        (idx_grad_bag),
    .idx_grad_row_valid  (idx_grad_row_valid),
    .grad_idx_row_ready  (grad_idx_row_ready),
    .idx_grad_row        (idx_grad_row),
    .walk_bag_valid      (u_walk.tok_push_valid && !u_walk.walk_dense_q2),
    .walk_low_err        (u_walk.walk_err_low_q2),
    .walk_high_err       (u_walk.walk_err_high_q2),
    .walk_out_of_range   (u_walk.walk_low_bad_q2 || u_walk.walk_high_bad_q2),
    .walk_decreasing     (u_walk.bag_decreasing)
);
