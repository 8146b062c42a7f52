// Release window checker

module fsh_rob_win_chk
  import fsh_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          adm_go,
    input logic  [         SERIAL_W-1:0] adm_serial,
    input mode_e                         adm_mode,
    input logic                          adm_empty,
    input logic  [$clog2(NUM_ACC+1)-1:0] adm_chunks,
    input logic  [          NUM_ACC-1:0] acc_busy_q,
    input logic  [          NUM_ACC-1:0] acc_done_q,
    input logic  [          NUM_ACC-1:0] acc_held,
    input logic  [          NUM_ACC-1:0] acc_pick_mask,
    input logic  [          NUM_ACC-1:0] acc_mean_q,
    input logic  [          NUM_ACC-1:0] acc_wsum_q,
    input logic  [         SERIAL_W-1:0] granted,
    input logic  [         SERIAL_W-1:0] written,
    input logic                          rel_go,
    input logic                          rel_final,
    input logic  [         SERIAL_W-1:0] rel_serial,
    input logic  [        ROB_SLOTS-1:0] rel_req,
    input logic  [        ROB_SLOTS-1:0] slot_admitted_q,
    input logic  [        ROB_SLOTS-1:0] slot_valid_q,
    input logic                          slot_insert,
    input logic  [       ROB_SLOT_W-1:0] ins_ptr_q,
    input logic                          adm_cand,
    input logic                          adm_owns_slot,
    input logic                          adm_acc_ok,
    input logic                          adm_mult_ok,
    input logic                          mean_drain,
    input logic  [        ROB_SLOTS-1:0] head_held,
    input fmt_e                          sel_fmt,
    input logic  [            DIM_W-1:0] sel_dim,
    input logic  [                  1:0] sel_reads
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [SERIAL_W-1:0] granted_ahead;
  logic [SERIAL_W-1:0] written_ahead;

  assign granted_ahead = granted - adm_serial;
  assign written_ahead = written - rel_serial;

  // Admission rules
  a_adm_slot_owned :
  assert property (adm_go |-> (granted_ahead != '0) && (granted_ahead <= SERIAL_W'(4)))
  else $error("fsh_rob_win_chk: bag of serial %0d admitted with %0d granted", adm_serial, granted);

  a_adm_idle_accs :
  assert property (adm_go && !adm_empty |-> ((acc_pick_mask & acc_held) == '0) && ($countones(
      acc_pick_mask
  ) == int'(adm_chunks)))
  else $error("fsh_rob_win_chk: accumulators %b given with %b busy", acc_pick_mask, acc_held);

  a_adm_multiplier :
  assert property (adm_go |->
      !((adm_mode == MODE_MEAN) && |(acc_held & acc_wsum_q)) &&
      !((adm_mode == MODE_WSUM) && |(acc_held & acc_mean_q)))
  else $error("fsh_rob_win_chk: multiplier shared by mean and weighted-sum bags");

  // Accumulator frees
  a_free_busy :
  assert property ((acc_done_q & ~acc_busy_q) == '0)
  else $error("fsh_rob_win_chk: accumulators %b freed while idle", acc_done_q & ~acc_busy_q);

  // Release and insertion
  a_final_written :
  assert property (rel_go && rel_final |-> (written_ahead < SERIAL_W'(4)))
  else
    $error("fsh_rob_win_chk: sample of serial %0d completed with %0d written", rel_serial, written);

  a_rel_admitted :
  assert property ((rel_req & ~(slot_valid_q & slot_admitted_q)) == '0)
  else $error("fsh_rob_win_chk: release from a bag outside the window");

  a_insert_free :
  assert property (slot_insert |-> !slot_valid_q[ins_ptr_q])
  else $error("fsh_rob_win_chk: bag inserted into a busy slot");

  // Cover points
  localparam int DIM_80 = 80 / DIM_STEP - 1;

  logic [$clog2(NUM_ACC+1)-1:0] last_chunks_q;
  logic adm_waits;

  assign adm_waits = adm_cand && adm_owns_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_chunks_q <= '0;
    end else if (adm_go && !adm_empty) begin
      last_chunks_q <= adm_chunks;
    end
  end

  c_win_wait_slot :
  cover property (adm_cand && !adm_owns_slot);

  c_win_wait_acc_d_change :
  cover property (adm_waits && !adm_acc_ok && adm_chunks != last_chunks_q);

  c_win_wait_mean_behind_wsum :
  cover property (adm_waits && adm_acc_ok && !adm_mult_ok && adm_mode == MODE_MEAN);

  c_win_wait_wsum_behind_mean :
  cover property (adm_waits && adm_acc_ok && !adm_mult_ok && adm_mode == MODE_WSUM &&
                  (acc_held & acc_mean_q) != '0);

  c_win_wait_mult_drain :
  cover property (adm_waits && adm_acc_ok && !adm_mult_ok && adm_mode == MODE_WSUM &&
                  (acc_held & acc_mean_q) == '0 && mean_drain);

  c_win_final_held :
  cover property ((head_held & slot_valid_q & slot_admitted_q) != '0);

  c_win_three_beats_bf16_d80 :
  cover property (rel_go && sel_reads == 2'd3 && sel_fmt == FMT_BF16 && int'(sel_dim) == DIM_80);

endmodule

bind fsh_rob_win fsh_rob_win_chk u_fsh_rob_win_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .adm_go         (adm_go),
    .adm_serial     (adm_serial),
    .adm_mode       (adm_mode),
    .adm_empty      (adm_empty),
    .adm_chunks     (adm_chunks),
    .acc_busy_q     (acc_busy_q),
    .acc_done_q     (acc_done_q),
    .acc_held       (acc_held),
    .acc_pick_mask  (acc_pick_mask),
    .acc_mean_q     (acc_mean_q),
    .acc_wsum_q     (acc_wsum_q),
    .granted        (granted),
    .written        (written),
    .rel_go         (rel_go),
    .rel_final      (head_final[rel_slot]),
    .rel_serial     (rel_bag.meta.serial),
    .rel_req        (rel_req),
    .slot_admitted_q(slot_admitted_q),
    .slot_valid_q   (slot_valid_q),
    .slot_insert    (slot_insert),
    .ins_ptr_q      (ins_ptr_q),
    .adm_cand       (adm_cand),
    .adm_owns_slot  (adm_owns_slot),
    .adm_acc_ok     (adm_acc_ok),
    .adm_mult_ok    (adm_mult_ok),
    .mean_drain     (mean_drain_q != '0),
    .head_held      (head_held),
    .sel_fmt        (sel_piece.ctl.fmt),
    .sel_dim        (sel_piece.ctl.meta.dim),
    .sel_reads      (sel_rd.reads)
);
