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
    input logic  [       ROB_SLOT_W-1:0] ins_ptr_q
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
    .ins_ptr_q      (ins_ptr_q)
);
