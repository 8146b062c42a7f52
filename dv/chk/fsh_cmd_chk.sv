// Command processor checker

module fsh_cmd_chk
  import fsh_pkg::*;
#(
    parameter int CQ_COUNT_W = $clog2(CQ_DEPTH + 1),
    parameter int JOB_CNT_W  = $clog2(MAX_JOBS + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     irq,
    input logic                     s_axil_awready,
    input logic                     s_axil_wready,
    input logic                     s_axil_bvalid,
    input logic                     s_axil_arready,
    input logic                     s_axil_rvalid,
    input logic                     cmd_issue_creq_valid,
    input logic                     issue_cmd_creq_ready,
    input creq_t                    cmd_issue_creq,
    input logic                     cmd_idx_job_valid,
    input logic                     idx_cmd_job_ready,
    input job_t                     cmd_idx_job,
    input logic                     cmd_idx_table_we,
    input logic                     cmd_idx_table_half,
    input logic    [           1:0] idx_cmd_half_free,
    input logic                     cmd_ow_job_valid,
    input logic                     ow_cmd_job_ready,
    input job_t                     cmd_ow_job,
    input logic                     cmd_grad_job_valid,
    input logic                     grad_cmd_job_ready,
    input job_t                     cmd_grad_job,
    input logic                     backward_go,
    input logic                     ow_cmd_end_valid,
    input jend_t                    ow_cmd_end,
    input logic    [           1:0] cmd_spad_ecc_clear,
    input logic    [ JOB_CNT_W-1:0] jobs_q,
    input logic    [CQ_COUNT_W-1:0] cq_count,
    input logic                     end_valid_q,
    input logic    [     JOB_W-1:0] end_job,
    input logic                     cq_push_ready,
    input logic                     fetch_cq_launch,
    input logic                     fetch_cq_start_valid,
    input logic    [     JOB_W-1:0] fetch_cq_start_job,
    input logic                     cmd_hot_job_valid,
    input logic                     hot_cmd_job_ready,
    input hotjob_t                  cmd_hot_job,
    input logic                     hot_cmd_end_valid,
    input logic                     hot_cmd_creq_valid,
    input logic                     cmd_hot_creq_ready,
    input creq_t                    hot_cmd_creq,
    input logic                     rob_ctl_resp_valid,
    input cresp_t                   rob_ctl_resp,
    input logic                     issue_cmd_ar_valid,
    input logic    [           1:0] bar_state_q,
    input logic                     hot_run,
    input logic                     fetch_barrier_q,
    input logic                     fetch_creq_valid,
    input logic                     fetch_creq_ready,
    input logic                     fetch_cq_barrier_valid,
    input logic    [     JOB_W-1:0] fetch_cq_barrier_job,
    input logic                     bar_end
);

  localparam int PAGE_LINES = 4096 / BEAT_BYTES;
  localparam int PAGE_LINE_W = $clog2(PAGE_LINES);

  logic        [   JOB_W-1:0] end_job_q;
  logic                       idx_fire;
  logic        [   JOB_W-1:0] launch_job_q;
  logic        [   JOB_W-1:0] start_job_q;
  logic        [MAX_JOBS-1:0] stamp_wait_q;
  logic        [MAX_JOBS-1:0] stamp_held_q;
  int unsigned                own_reads_q;
  int unsigned                own_ar_wait_q;
  logic                       own_take;
  logic                       own_last;

  assign idx_fire = cmd_idx_job_valid & idx_cmd_job_ready;

  // Skip the first edge, which can come before any reset edge in simulation
  bit edge_seen = 1'b0;

  always @(posedge clk) edge_seen <= 1'b1;

  // Quiet outputs during reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready &&
      !s_axil_rvalid && !cmd_issue_creq_valid && !cmd_idx_job_valid && !cmd_idx_table_we &&
      !cmd_ow_job_valid && !irq && (cmd_spad_ecc_clear == '0) && !cmd_hot_job_valid &&
      !cmd_hot_creq_ready && !cmd_grad_job_valid)
  else $error("fsh_cmd_chk: valid, ready or pulse output set during reset");

  // Expected slot of the next job end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_job_q <= '0;
    end else if (ow_cmd_end_valid || bar_end) begin
      end_job_q <= end_job_q + JOB_W'(1);
    end
  end

  // Start stamps waiting for their descriptor handshake, and stamps held until the entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_job_q <= '0;
      start_job_q  <= '0;
      stamp_wait_q <= '0;
      stamp_held_q <= '0;
    end else begin
      if (fetch_cq_launch) begin
        launch_job_q <= launch_job_q + JOB_W'(1);
        stamp_wait_q[launch_job_q] <= 1'b1;
      end
      if (fetch_cq_start_valid) begin
        start_job_q <= start_job_q + JOB_W'(1);
        stamp_wait_q[fetch_cq_start_job] <= 1'b0;
        stamp_held_q[fetch_cq_start_job] <= 1'b1;
      end
      if (end_valid_q) begin
        stamp_held_q[end_job] <= 1'b0;
      end
    end
  end

  // Own control reads outstanding, up to their last beat and their address report
  assign own_take = fetch_creq_valid & fetch_creq_ready;
  assign own_last = rob_ctl_resp_valid & (rob_ctl_resp.requester == CREQ_CMD) &
      rob_ctl_resp.last & !hot_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_reads_q   <= 0;
      own_ar_wait_q <= 0;
    end else begin
      own_reads_q   <= own_reads_q + 32'(own_take) - 32'(own_last);
      own_ar_wait_q <= own_ar_wait_q + 32'(own_take) - 32'(issue_cmd_ar_valid && !hot_run);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Offers held until taken
  a_creq_hold :
  assert property (cmd_issue_creq_valid && !issue_cmd_creq_ready |=>
      cmd_issue_creq_valid && $stable(
      cmd_issue_creq
  ))
  else $error("fsh_cmd_chk: control read request changed while stalled");

  a_idx_job_hold :
  assert property (cmd_idx_job_valid && !idx_cmd_job_ready |=> cmd_idx_job_valid && $stable(
      cmd_idx_job
  ))
  else $error("fsh_cmd_chk: index fetch job token changed while stalled");

  a_ow_job_hold :
  assert property (cmd_ow_job_valid && !ow_cmd_job_ready |=> cmd_ow_job_valid && $stable(
      cmd_ow_job
  ))
  else $error("fsh_cmd_chk: output writer job token changed while stalled");

  a_grad_job_hold :
  assert property (cmd_grad_job_valid && !grad_cmd_job_ready |=> cmd_grad_job_valid && $stable(
      cmd_grad_job
  ))
  else $error("fsh_cmd_chk: gradient unit job token changed while stalled");

  // Backward jobs reach the gradient unit and the index fetch alone
  a_grad_job_accepted :
  assert property (cmd_grad_job_valid |-> cmd_grad_job.backward && !cmd_grad_job.rejected &&
      (cmd_grad_job.err == ERR_NONE))
  else $error("fsh_cmd_chk: gradient unit job token not an accepted backward job");

  a_backward_alone :
  assert property (backward_go |-> (jobs_q == JOB_CNT_W'(1)) && fetch_barrier_q)
  else $error("fsh_cmd_chk: backward job sent with %0d jobs in flight", jobs_q);

  // Control read shape
  a_creq_shape :
  assert property (cmd_issue_creq_valid |->
      (cmd_issue_creq.addr[BEAT_OFFSET_W-1:0] == '0) &&
      (int'(cmd_issue_creq.len) < CTRL_MAX_BEATS) &&
      (int'(cmd_issue_creq.addr[BEAT_OFFSET_W+:PAGE_LINE_W]) + int'(cmd_issue_creq.len) <
       PAGE_LINES))
  else
    $error(
        "fsh_cmd_chk: control read %h len %0d misaligned, too long or across 4 KB",
        cmd_issue_creq.addr,
        cmd_issue_creq.len
    );

  // Only accepted jobs reach the index fetch
  a_idx_job_accepted :
  assert property (cmd_idx_job_valid |-> !cmd_idx_job.rejected && (cmd_idx_job.err == ERR_NONE))
  else $error("fsh_cmd_chk: rejected job sent to the index fetch");

  a_ow_job_err :
  assert property (cmd_ow_job_valid |-> cmd_ow_job.rejected == (cmd_ow_job.err != ERR_NONE))
  else $error("fsh_cmd_chk: job token rejected flag and error disagree");

  // Jobs in flight and reserved completion entries
  a_jobs_max :
  assert property (int'(jobs_q) <= MAX_JOBS)
  else $error("fsh_cmd_chk: %0d jobs in flight", jobs_q);

  a_cq_reserved :
  assert property (int'(cq_count) + int'(jobs_q) <= CQ_DEPTH)
  else $error("fsh_cmd_chk: %0d entries and %0d jobs exceed the queue", cq_count, jobs_q);

  a_cq_push_room :
  assert property (end_valid_q |-> cq_push_ready)
  else $error("fsh_cmd_chk: completion entry written to a full queue");

  // Job ends come back in ring order
  a_end_in_flight :
  assert property (ow_cmd_end_valid |-> jobs_q != '0)
  else $error("fsh_cmd_chk: job end with no job in flight");

  a_end_order :
  assert property (ow_cmd_end_valid |-> ow_cmd_end.job == end_job_q)
  else $error("fsh_cmd_chk: job end for slot %0d, expected slot %0d", ow_cmd_end.job, end_job_q);

  a_bar_end_order :
  assert property (bar_end |-> !ow_cmd_end_valid && (fetch_cq_barrier_job == end_job_q))
  else
    $error(
        "fsh_cmd_chk: pin or unpin job end for slot %0d, expected slot %0d",
        fetch_cq_barrier_job,
        end_job_q
    );

  // Start stamps, one per job slot, taken in ring order before the entry is written
  a_stamp_slot_free :
  assert property (fetch_cq_launch |-> !stamp_wait_q[launch_job_q] && !stamp_held_q[launch_job_q])
  else
    $error(
        "fsh_cmd_chk: job launched into slot %0d with its start stamp still in use", launch_job_q
    );

  a_stamp_expected :
  assert property (fetch_cq_start_valid |-> stamp_wait_q[fetch_cq_start_job] &&
      (fetch_cq_start_job == start_job_q))
  else
    $error(
        "fsh_cmd_chk: start stamp for slot %0d, expected slot %0d waiting",
        fetch_cq_start_job,
        start_job_q
    );

  a_stamp_before_entry :
  assert property (end_valid_q |-> stamp_held_q[end_job])
  else $error("fsh_cmd_chk: completion entry of slot %0d written without a start stamp", end_job);

  // Table RAM halves
  a_table_write_free :
  assert property (cmd_idx_table_we |-> idx_cmd_half_free[cmd_idx_table_half])
  else $error("fsh_cmd_chk: table write to half %0d while it is not free", cmd_idx_table_half);

  a_half_cleared :
  assert property (idx_fire |-> ##2 !idx_cmd_half_free[$past(cmd_idx_job.table_half, 2)])
  else $error("fsh_cmd_chk: half still free two cycles after its job token");

  // Pin and unpin jobs run alone
  a_hot_job_alone :
  assert property (cmd_hot_job_valid |-> (jobs_q == JOB_CNT_W'(1)) && fetch_barrier_q)
  else $error("fsh_cmd_chk: pin or unpin job offered with %0d jobs in flight", jobs_q);

  a_hot_no_fetch :
  assert property (fetch_barrier_q |-> !fetch_cq_launch)
  else $error("fsh_cmd_chk: descriptor fetched while a pin or unpin job is in flight");

  a_hot_sequence :
  assert property ((bar_state_q != '0) |-> fetch_cq_barrier_valid)
  else $error("fsh_cmd_chk: pin or unpin sequence running without its job at the loader");

  a_hot_job_hold :
  assert property (cmd_hot_job_valid && !hot_cmd_job_ready |=> cmd_hot_job_valid && $stable(
      cmd_hot_job
  ))
  else $error("fsh_cmd_chk: pin or unpin job changed while stalled");

  a_hot_job_kind :
  assert property (cmd_hot_job_valid |-> cmd_hot_job.kind inside {HOT_JOB_PIN, HOT_JOB_UNPIN,
                                                                  HOT_JOB_UNPIN_ALL})
  else $error("fsh_cmd_chk: pin or unpin job of kind %0d", cmd_hot_job.kind);

  a_hot_handover_quiet :
  assert property (cmd_hot_job_valid && hot_cmd_job_ready |->
      (own_reads_q == 0) && (own_ar_wait_q == 0) && !fetch_creq_valid)
  else
    $error(
        "fsh_cmd_chk: job handed to the fill engine with %0d own reads and %0d addresses outstanding",
        own_reads_q,
        own_ar_wait_q
    );

  a_hot_end_expected :
  assert property (hot_cmd_end_valid |-> hot_run)
  else $error("fsh_cmd_chk: pin or unpin job end with no job at the fill engine");

  a_ow_end_not_hot :
  assert property (ow_cmd_end_valid |-> (bar_state_q == '0))
  else $error("fsh_cmd_chk: gather job end while a pin or unpin job runs");

  // Control read channel borrowed by the fill engine
  a_creq_mux_hot :
  assert property (hot_run |-> (cmd_issue_creq_valid == hot_cmd_creq_valid) &&
      (!hot_cmd_creq_valid || (cmd_issue_creq == hot_cmd_creq)) &&
      (cmd_hot_creq_ready == issue_cmd_creq_ready) && !fetch_creq_ready)
  else $error("fsh_cmd_chk: control read channel not passed to the fill engine");

  a_creq_mux_own :
  assert property (!hot_run |-> (cmd_issue_creq_valid == fetch_creq_valid) && !cmd_hot_creq_ready)
  else $error("fsh_cmd_chk: control read channel not with the command processor");

  a_hot_creq_in_job :
  assert property (hot_cmd_creq_valid |-> hot_run)
  else $error("fsh_cmd_chk: fill engine control read with no job running");

  a_own_creq_quiet :
  assert property (hot_run |-> !fetch_creq_valid)
  else $error("fsh_cmd_chk: own control read waiting while the fill engine has the channel");

  // Cover points
  c_cmd_hot_behind_gather :
  cover property (fetch_cq_barrier_valid && (jobs_q > JOB_CNT_W'(1)));

  c_cmd_hot_creq_stall :
  cover property (hot_run && hot_cmd_creq_valid && !issue_cmd_creq_ready);

  c_cmd_cq_full :
  cover property (cq_count == CQ_COUNT_W'(CQ_DEPTH));

  c_cmd_cq_reserved :
  cover property (jobs_q != '0 && int'(cq_count) + int'(jobs_q) == CQ_DEPTH);

  c_cmd_jobs_max :
  cover property (jobs_q == JOB_CNT_W'(MAX_JOBS));

  c_cmd_table_load_overlap :
  cover property (cmd_idx_table_we && !idx_cmd_half_free[!cmd_idx_table_half]);

  covergroup cg_cmd_errors @(posedge clk iff (rst_n && ow_cmd_end_valid));
    cp_desc_err: coverpoint ow_cmd_end.errs[ERR_DESC-1] {bins seen = {1'b1};}
    cp_desc_invalid: coverpoint ow_cmd_end.errs[ERR_DESC_INVALID-1] {bins seen = {1'b1};}
    cp_offset_err: coverpoint ow_cmd_end.errs[ERR_OFFSET-1] {bins seen = {1'b1};}
    cp_idx_range: coverpoint ow_cmd_end.errs[ERR_IDX_RANGE-1] {bins seen = {1'b1};}
    cp_rd_err: coverpoint ow_cmd_end.errs[ERR_RD-1] {bins seen = {1'b1};}
    cp_ecc_ue: coverpoint ow_cmd_end.errs[ERR_ECC_UE-1] {bins seen = {1'b1};}
    cp_wr_err: coverpoint ow_cmd_end.errs[ERR_WR-1] {bins seen = {1'b1};}
  endgroup

  cg_cmd_errors u_cg_cmd_errors = new;

endmodule

bind fsh_cmd fsh_cmd_chk u_fsh_cmd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .cmd_issue_creq_valid(cmd_issue_creq_valid),
    .issue_cmd_creq_ready(issue_cmd_creq_ready),
    .cmd_issue_creq(cmd_issue_creq),
    .cmd_idx_job_valid(cmd_idx_job_valid),
    .idx_cmd_job_ready(idx_cmd_job_ready),
    .cmd_idx_job(cmd_idx_job),
    .cmd_idx_table_we(cmd_idx_table_we),
    .cmd_idx_table_half(cmd_idx_table_half),
    .idx_cmd_half_free(idx_cmd_half_free),
    .cmd_ow_job_valid(cmd_ow_job_valid),
    .ow_cmd_job_ready(ow_cmd_job_ready),
    .cmd_ow_job(cmd_ow_job),
    .cmd_grad_job_valid(cmd_grad_job_valid),
    .grad_cmd_job_ready(grad_cmd_job_ready),
    .cmd_grad_job(cmd_grad_job),
    .backward_go(u_fetch.token_go && u_fetch.ld_entry_q.backward && (u_fetch.job_err == ERR_NONE)),
    .ow_cmd_end_valid(ow_cmd_end_valid),
    .ow_cmd_end(ow_cmd_end),
    .cmd_spad_ecc_clear(cmd_spad_ecc_clear),
    .jobs_q(jobs_q),
    .cq_count(cq_count),
    .end_valid_q(end_valid_q),
    .end_job(end_q.job),
    .cq_push_ready(cq_push_ready),
    .fetch_cq_launch(fetch_cq_launch),
    .fetch_cq_start_valid(fetch_cq_start_valid),
    .fetch_cq_start_job(fetch_cq_start_job),
    .cmd_hot_job_valid(cmd_hot_job_valid),
    .hot_cmd_job_ready(hot_cmd_job_ready),
    .cmd_hot_job(cmd_hot_job),
    .hot_cmd_end_valid(hot_cmd_end_valid),
    .hot_cmd_creq_valid(hot_cmd_creq_valid),
    .cmd_hot_creq_ready(cmd_hot_creq_ready),
    .hot_cmd_creq(hot_cmd_creq),
    .rob_ctl_resp_valid(rob_ctl_resp_valid),
    .rob_ctl_resp(rob_ctl_resp),
    .issue_cmd_ar_valid(issue_cmd_ar_valid),
    .bar_state_q(bar_state_q),
    .hot_run(hot_run),
    .fetch_barrier_q(u_fetch.barrier_q),
    .fetch_creq_valid(fetch_creq_valid),
    .fetch_creq_ready(fetch_creq_ready),
    .fetch_cq_barrier_valid(fetch_cq_barrier_valid),
    .fetch_cq_barrier_job(fetch_cq_barrier_job),
    .bar_end(bar_hot_end | bar_reject_end)
);
