// Hot-row cache fill list reader checker

module fsh_hot_fill_list_chk
  import fsh_pkg::*;
  import fsh_hot_fill_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          job_take,
    input logic                          list_wr_en,
    input logic        [LIST_SLOT_W-1:0] beat_slot,
    input logic                          list_rd_en,
    input logic        [LIST_SLOT_W-1:0] list_head_q,
    input logic        [ LIST_BEATS-1:0] list_filled_q,
    input logic        [  LIST_SLOT_W:0] list_credit_q,
    input logic                          entry_valid,
    input logic                          entry_ready,
    input list_entry_t                   entry
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // List buffer space
  a_credit_max :
  assert property (int'(list_credit_q) <= LIST_BEATS)
  else $error("fsh_hot_fill_list_chk: %0d list credits of %0d", list_credit_q, LIST_BEATS);

  a_write_free :
  assert property (list_wr_en |-> !list_filled_q[beat_slot])
  else $error("fsh_hot_fill_list_chk: list beat %0d written before it was read", beat_slot);

  a_read_filled :
  assert property (list_rd_en |-> list_filled_q[list_head_q])
  else $error("fsh_hot_fill_list_chk: list beat %0d read before it was written", list_head_q);

  a_job_empty :
  assert property (job_take |-> list_filled_q == '0)
  else $error("fsh_hot_fill_list_chk: job taken with list beats %b unread", list_filled_q);

  // Entries
  a_entry_stable :
  assert property (entry_valid && !entry_ready && !job_take |=> entry_valid && $stable(entry))
  else $error("fsh_hot_fill_list_chk: entry changed before it was taken");

endmodule

bind fsh_hot_fill_list fsh_hot_fill_list_chk u_fsh_hot_fill_list_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_take     (job_take),
    .list_wr_en   (list_wr_en),
    .beat_slot    (beat_slot),
    .list_rd_en   (list_rd_en),
    .list_head_q  (list_head_q),
    .list_filled_q(list_filled_q),
    .list_credit_q(list_credit_q),
    .entry_valid  (entry_valid),
    .entry_ready  (entry_ready),
    .entry        (entry)
);
