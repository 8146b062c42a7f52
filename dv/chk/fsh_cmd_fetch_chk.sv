// Descriptor and table array fetch checker

module fsh_cmd_fetch_chk
  import fsh_pkg::*;
#(
    parameter int RING_IDX_W = 16,
    parameter int COUNT_W    = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [RING_IDX_W-1:0] regs_fetch_ring_size,
    input logic [RING_IDX_W-1:0] ring_head_q,
    input logic                  launch_take,
    input logic [     JOB_W-1:0] launch_job_q,
    input logic [  MAX_JOBS-1:0] desc_pending_q,
    input logic [  MAX_JOBS-1:0] desc_ready_q,
    input logic                  resp_valid_q,
    input logic                  resp_table,
    input logic [     JOB_W-1:0] resp_job,
    input logic                  tbl_arrive,
    input logic [   COUNT_W-1:0] tbl_count_q,
    input logic [     JOB_W-1:0] ld_job_q,
    input logic [    FEAT_W-1:0] ld_tables,
    input logic [           2:0] ld_state_q,
    input logic                  half_take,
    input logic                  ld_half_q,
    input logic [           1:0] idx_cmd_half_free,
    input logic [           1:0] half_busy_q,
    input logic                  ow_push_ready,
    input logic                  idx_push_ready,
    input logic                  grad_push_ready,
    input logic                  job_rejected,
    input logic                  barrier_q
);

  // Loader states as encoded in the fetch pipeline
  localparam logic [2:0] LD_TOKEN = 3'd5;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Ring head stays inside the ring
  a_head_range :
  assert property ((regs_fetch_ring_size == '0) ? (ring_head_q == '0) :
                   (ring_head_q < regs_fetch_ring_size))
  else $error("fsh_cmd_fetch_chk: head %0d outside ring of %0d", ring_head_q, regs_fetch_ring_size);

  // A launched job slot holds nothing
  a_launch_slot_free :
  assert property (launch_take |-> !desc_pending_q[launch_job_q] && !desc_ready_q[launch_job_q])
  else $error("fsh_cmd_fetch_chk: launch into busy job slot %0d", launch_job_q);

  // Descriptor reads go one at a time, because the kind decides whether the next may start
  a_launch_alone :
  assert property (launch_take |-> (desc_pending_q == '0) && !barrier_q)
  else $error("fsh_cmd_fetch_chk: descriptor launched with a read or a pin job outstanding");

  // Every response beat is expected
  a_desc_expected :
  assert property (resp_valid_q && !resp_table |-> desc_pending_q[resp_job])
  else $error("fsh_cmd_fetch_chk: descriptor beat for slot %0d with no read pending", resp_job);

  a_table_expected :
  assert property (resp_valid_q && resp_table |-> tbl_arrive && (resp_job == ld_job_q))
  else $error("fsh_cmd_fetch_chk: table beat for slot %0d not expected", resp_job);

  a_table_count :
  assert property (int'(tbl_count_q) <= int'(ld_tables))
  else $error("fsh_cmd_fetch_chk: %0d table beats for %0d tables", tbl_count_q, ld_tables);

  // A half is claimed only when free on both sides
  a_half_claim :
  assert property (half_take |-> idx_cmd_half_free[ld_half_q] && !half_busy_q[ld_half_q])
  else $error("fsh_cmd_fetch_chk: half %0d claimed while in use", ld_half_q);

  // Token queues always have room, because space is reserved per job
  a_token_room :
  assert property (ld_state_q == LD_TOKEN |-> ow_push_ready &&
      (job_rejected || (idx_push_ready && grad_push_ready)))
  else $error("fsh_cmd_fetch_chk: job token queue full");

endmodule

bind fsh_cmd_fetch fsh_cmd_fetch_chk #(
    .RING_IDX_W(RING_IDX_W),
    .COUNT_W   (COUNT_W)
) u_fsh_cmd_fetch_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_fetch_ring_size(regs_fetch_ring_size),
    .ring_head_q         (ring_head_q),
    .launch_take         (launch_take),
    .launch_job_q        (launch_job_q),
    .desc_pending_q      (desc_pending_q),
    .desc_ready_q        (desc_ready_q),
    .resp_valid_q        (resp_valid_q),
    .resp_table          (resp_table),
    .resp_job            (resp_job),
    .tbl_arrive          (tbl_arrive),
    .tbl_count_q         (tbl_count_q),
    .ld_job_q            (ld_job_q),
    .ld_tables           (ld_entry_q.tables),
    .ld_state_q          (ld_state_q),
    .half_take           (half_take),
    .ld_half_q           (ld_half_q),
    .idx_cmd_half_free   (idx_cmd_half_free),
    .half_busy_q         (half_busy_q),
    .ow_push_ready       (ow_push_ready),
    .idx_push_ready      (idx_push_ready),
    .grad_push_ready     (grad_push_ready),
    .job_rejected        (job_err != ERR_NONE),
    .barrier_q           (barrier_q)
);
