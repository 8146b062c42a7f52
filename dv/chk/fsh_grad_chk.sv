// Gradient unit checker

module fsh_grad_chk
  import fsh_pkg::*;
#(
    parameter int NUM_RD_PORTS = 2
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            busy_q,
    input job_t                                            job_q,
    input logic                                            cmd_grad_job_valid,
    input logic                                            grad_cmd_job_ready,
    input job_t                                            cmd_grad_job,
    input logic                                            idx_grad_bag_valid,
    input logic                                            grad_idx_bag_ready,
    input bag_t                                            idx_grad_bag,
    input logic                                            idx_grad_row_valid,
    input logic                                            grad_idx_row_ready,
    input rowreq_t                                         idx_grad_row,
    input logic                                            grad_issue_rd_valid,
    input logic                                            issue_grad_rd_ready,
    input drd_t                                            grad_issue_rd,
    input logic                                            dy_rd_valid,
    input logic                                            dy_rd_ready,
    input drd_t                                            dy_rd,
    input logic                                            row_rd_valid,
    input logic    [ NUM_RD_PORTS-1:0]                     rob_grad_beat_valid,
    input logic                                            grad_ow_beat_valid,
    input logic                                            ow_grad_beat_ready,
    input gwbeat_t                                         grad_ow_beat,
    input logic                                            grad_ow_end_valid,
    input logic                                            ow_grad_end_ready,
    input gend_t                                           grad_ow_end,
    input logic                                            grad_hot_upd_valid,
    input logic                                            close_valid,
    input logic                                            list_rd_en,
    input logic                                            acc_rd_en,
    input logic    [GRAD_COUNTERS-1:0][GRAD_COUNTER_W-1:0] grad_cmd_count,
    input logic    [GRAD_COUNTERS-1:0]                     cmd_grad_count_clear
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Senders hold their requests until taken
  a_job_hold :
  assert property (cmd_grad_job_valid && !grad_cmd_job_ready |=> cmd_grad_job_valid && $stable(
      cmd_grad_job
  ))
  else $error("fsh_grad_chk: job token changed while stalled");

  a_bag_hold :
  assert property (idx_grad_bag_valid && !grad_idx_bag_ready |=> idx_grad_bag_valid && $stable(
      idx_grad_bag
  ))
  else $error("fsh_grad_chk: bag token changed while stalled");

  a_row_hold :
  assert property (idx_grad_row_valid && !grad_idx_row_ready |=> idx_grad_row_valid && $stable(
      idx_grad_row
  ))
  else $error("fsh_grad_chk: row request changed while stalled");

  a_dy_rd_hold :
  assert property (dy_rd_valid && !dy_rd_ready |=> dy_rd_valid && $stable(dy_rd))
  else $error("fsh_grad_chk: dY read changed while stalled");

  a_issue_hold :
  assert property (grad_issue_rd_valid && !issue_grad_rd_ready |=> grad_issue_rd_valid && $stable(
      grad_issue_rd
  ))
  else $error("fsh_grad_chk: direct read changed while stalled");

  a_beat_hold :
  assert property (grad_ow_beat_valid && !ow_grad_beat_ready |=> grad_ow_beat_valid && $stable(
      grad_ow_beat
  ))
  else $error("fsh_grad_chk: row beat changed while stalled");

  a_end_hold :
  assert property (grad_ow_end_valid && !ow_grad_end_ready |=> grad_ow_end_valid && $stable(
      grad_ow_end
  ))
  else $error("fsh_grad_chk: job status changed while stalled");

  // Reads carry the tag of their requester
  a_dy_tag :
  assert property (dy_rd_valid |-> !dy_rd.tag[GRAD_TAG_ROW])
  else $error("fsh_grad_chk: dY read with the row tag bit");

  // Nothing moves outside a backward job
  a_job_backward :
  assert property (busy_q |-> job_q.backward)
  else $error("fsh_grad_chk: job without the backward flag");

  // B responses of the last rows may still arrive after the status is taken
  a_idle_quiet :
  assert property (!busy_q |-> !grad_issue_rd_valid && !dy_rd_valid && !row_rd_valid &&
      (rob_grad_beat_valid == '0) && !grad_ow_beat_valid && !grad_ow_end_valid &&
      !grad_hot_upd_valid && !close_valid && !list_rd_en && !acc_rd_en)
  else $error("fsh_grad_chk: backward activity outside a backward job");

  a_inputs_in_job :
  assert property (!busy_q |-> !(idx_grad_bag_valid && grad_idx_bag_ready) &&
      !(idx_grad_row_valid && grad_idx_row_ready))
  else $error("fsh_grad_chk: bag or row taken outside a backward job");

  // Counters saturate, and a clearing write wins
  for (genvar c = 0; c < GRAD_COUNTERS; c++) begin : g_count
    a_count_clear :
    assert property (cmd_grad_count_clear[c] |=> grad_cmd_count[c] == '0)
    else $error("fsh_grad_chk: counter %0d not cleared", c);

    a_count_saturate :
    assert property (!cmd_grad_count_clear[c] |=> grad_cmd_count[c] >= $past(grad_cmd_count[c]))
    else $error("fsh_grad_chk: counter %0d went down or wrapped", c);
  end : g_count

endmodule

bind fsh_grad fsh_grad_chk #(
    .NUM_RD_PORTS(NUM_RD_PORTS)
) u_fsh_grad_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .busy_q              (busy_q),
    .job_q               (job_q),
    .cmd_grad_job_valid  (cmd_grad_job_valid),
    .grad_cmd_job_ready  (grad_cmd_job_ready),
    .cmd_grad_job        (cmd_grad_job),
    .idx_grad_bag_valid  (idx_grad_bag_valid),
    .grad_idx_bag_ready  (grad_idx_bag_ready),
    .idx_grad_bag        (idx_grad_bag),
    .idx_grad_row_valid  (idx_grad_row_valid),
    .grad_idx_row_ready  (grad_idx_row_ready),
    .idx_grad_row        (idx_grad_row),
    .grad_issue_rd_valid (grad_issue_rd_valid),
    .issue_grad_rd_ready (issue_grad_rd_ready),
    .grad_issue_rd       (grad_issue_rd),
    .dy_rd_valid         (dy_rd_valid),
    .dy_rd_ready         (dy_rd_ready),
    .dy_rd               (dy_rd),
    .row_rd_valid        (row_rd_valid),
    .rob_grad_beat_valid (rob_grad_beat_valid),
    .grad_ow_beat_valid  (grad_ow_beat_valid),
    .ow_grad_beat_ready  (ow_grad_beat_ready),
    .grad_ow_beat        (grad_ow_beat),
    .grad_ow_end_valid   (grad_ow_end_valid),
    .ow_grad_end_ready   (ow_grad_end_ready),
    .grad_ow_end         (grad_ow_end),
    .grad_hot_upd_valid  (grad_hot_upd_valid),
    .close_valid         (close_valid),
    .list_rd_en          (list_rd_en),
    .acc_rd_en           (acc_rd_en),
    .grad_cmd_count      (grad_cmd_count),
    .cmd_grad_count_clear(cmd_grad_count_clear)
);
