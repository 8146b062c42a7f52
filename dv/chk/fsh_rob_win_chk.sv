// Release window checker

module fsh_rob_win_chk
  import fsh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  adm_go,
    input bag_t                  adm_bag,
    input logic                  adm_empty,
    input logic [   NUM_ACC-1:0] acc_held,
    input logic [   NUM_ACC-1:0] acc_pick_mask,
    input logic [   NUM_ACC-1:0] acc_mean_q,
    input logic [   NUM_ACC-1:0] acc_wsum_q,
    input logic [  SERIAL_W-1:0] granted,
    input logic [  SERIAL_W-1:0] written,
    input logic [ ROB_SLOTS-1:0] rel_req,
    input logic [ ROB_SLOTS-1:0] slot_admitted_q,
    input logic [ ROB_SLOTS-1:0] slot_valid_q,
    input logic                  slot_insert,
    input logic [ROB_SLOT_W-1:0] ins_ptr_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [SERIAL_W-1:0] granted_ahead;
  logic [SERIAL_W-1:0] written_ahead;

  assign granted_ahead = granted - adm_bag.meta.serial;
  assign written_ahead = written - adm_bag.meta.serial;

  // Admission rules
  a_adm_slot_owned :
  assert property (adm_go |-> (granted_ahead != '0) && (granted_ahead <= SERIAL_W'(4)))
  else
    $error(
        "fsh_rob_win_chk: bag of serial %0d admitted with %0d granted", adm_bag.meta.serial, granted
    );

  a_adm_last_written :
  assert property (adm_go && (adm_bag.feature == adm_bag.meta.last_feature) |->
      (written_ahead < SERIAL_W'(4)))
  else
    $error(
        "fsh_rob_win_chk: last bag of serial %0d admitted with %0d written",
        adm_bag.meta.serial,
        written
    );

  a_adm_idle_accs :
  assert property (adm_go && !adm_empty |-> ((acc_pick_mask & acc_held) == '0) && ($countones(
      acc_pick_mask
  ) == int'(pool_chunks(
      adm_bag.meta.dim
  ))))
  else $error("fsh_rob_win_chk: accumulators %b given with %b busy", acc_pick_mask, acc_held);

  a_adm_multiplier :
  assert property (adm_go |->
      !((adm_bag.mode == MODE_MEAN) && |(acc_held & acc_wsum_q)) &&
      !((adm_bag.mode == MODE_WSUM) && |(acc_held & acc_mean_q)))
  else $error("fsh_rob_win_chk: multiplier shared by mean and weighted-sum bags");

  // Release and insertion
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
    .adm_bag        (adm_bag),
    .adm_empty      (adm_empty),
    .acc_held       (acc_held),
    .acc_pick_mask  (acc_pick_mask),
    .acc_mean_q     (acc_mean_q),
    .acc_wsum_q     (acc_wsum_q),
    .granted        (granted),
    .written        (written),
    .rel_req        (rel_req),
    .slot_admitted_q(slot_admitted_q),
    .slot_valid_q   (slot_valid_q),
    .slot_insert    (slot_insert),
    .ins_ptr_q      (ins_ptr_q)
);
