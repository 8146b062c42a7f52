// List fetch checker

module fsh_idx_list_chk
  import fsh_pkg::*;
  import fsh_idx_pkg::*;
#(
    parameter int SLOTS = 128,
    parameter int ORDER_DEPTH = 64
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               resp_mine,
    input logic   [        $clog2(SLOTS)-1:0] resp_slot,
    input logic   [          ORDER_DEPTH-1:0] order_valid_q,
    input logic   [  $clog2(ORDER_DEPTH)-1:0] resp_order,
    input logic   [                SLOTS-1:0] slot_map_q,
    input logic   [      $clog2(SLOTS+1)-1:0] slot_free_q,
    input logic   [$clog2(ORDER_DEPTH+1)-1:0] order_free_q,
    input logic   [      $clog2(SLOTS+1)-1:0] held_count_q,
    input logic   [                SLOTS-1:0] held_map_q,
    input logic   [           2**TABLE_W-1:0] held_valid_q,
    input logic                               cons_fire,
    input logic                               cons_load,
    input logic                               desc_valid,
    input ldesc_t                             desc,
    input logic                               issue_fire,
    input logic   [                      4:0] read_beats
);

  localparam int SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Space accounting
  a_slot_free_max :
  assert property (slot_free_q <= SLOT_CNT_W'(SLOTS))
  else $error("fsh_idx_list_chk: %0d free slots of %0d", slot_free_q, SLOTS);

  a_order_free_max :
  assert property (order_free_q <= ORDER_CNT_W'(ORDER_DEPTH))
  else $error("fsh_idx_list_chk: %0d free order entries of %0d", order_free_q, ORDER_DEPTH);

  a_slot_map_count :
  assert property ($countones(slot_map_q) >= int'(slot_free_q))
  else
    $error(
        "fsh_idx_list_chk: %0d slots marked free, %0d counted", $countones(slot_map_q), slot_free_q
    );

  a_held_count :
  assert property (($countones(
      held_map_q
  ) == int'(held_count_q)) && ($countones(
      held_valid_q
  ) == int'(held_count_q)))
  else
    $error(
        "fsh_idx_list_chk: held count %0d, map %0d, tables %0d",
        held_count_q,
        $countones(
            held_map_q
        ),
        $countones(
            held_valid_q
        )
    );

  a_held_not_free :
  assert property ((held_map_q & slot_map_q) == '0)
  else $error("fsh_idx_list_chk: a held slot is marked free");

  a_issue_space :
  assert property (issue_fire |-> (read_beats != '0) &&
      (slot_free_q >= SLOT_CNT_W'(read_beats)) && (order_free_q >= ORDER_CNT_W'(read_beats)))
  else $error("fsh_idx_list_chk: read of %0d beats without space", read_beats);

  // A beat lands in a free slot and an empty order entry
  a_land_free :
  assert property (resp_mine |-> slot_map_q[resp_slot] && !order_valid_q[resp_order])
  else
    $error(
        "fsh_idx_list_chk: beat landed on slot %0d or order entry %0d in use", resp_slot, resp_order
    );

  // A shared range continues in the beat held for its table
  a_share_held :
  assert property (cons_fire && cons_load && desc.shared |-> held_valid_q[desc.table_index])
  else $error("fsh_idx_list_chk: shared range of table %0d without a held beat", desc.table_index);

  a_desc_len :
  assert property (desc_valid |-> desc.len != '0)
  else $error("fsh_idx_list_chk: empty range queued");

endmodule

bind fsh_idx_list fsh_idx_list_chk #(
    .SLOTS      (SLOTS),
    .ORDER_DEPTH(ORDER_DEPTH)
) u_fsh_idx_list_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .resp_mine    (resp_mine),
    .resp_slot    (resp_slot),
    .order_valid_q(order_valid_q),
    .resp_order   (resp_order),
    .slot_map_q   (slot_map_q),
    .slot_free_q  (slot_free_q),
    .order_free_q (order_free_q),
    .held_count_q (held_count_q),
    .held_map_q   (held_map_q),
    .held_valid_q (held_valid_q),
    .cons_fire    (cons_fire),
    .cons_load    (cons_load),
    .desc_valid   (desc_valid),
    .desc         (desc),
    .issue_fire   (issue_fire),
    .read_beats   (read_beats)
);
