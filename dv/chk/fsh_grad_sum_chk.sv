// Gradient flush row sum checker

module fsh_grad_sum_chk
  import fsh_pkg::*;
#(
    parameter int RESULT_BEATS = 64
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [$clog2(RESULT_BEATS+1)-1:0] ring_free_q,
    input logic                              out_push,
    input logic                              out_push_ready,
    input logic                              verdict_push,
    input logic                              verdict_push_ready,
    input logic                              queue_valid,
    input logic                              verdict_valid,
    input logic                              acc_rd_en,
    input logic                              seq_valid_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Finished beats stay inside the ring and the output queue
  a_ring_bound :
  assert property (ring_free_q <= ($clog2(RESULT_BEATS + 1))'(RESULT_BEATS))
  else $error("fsh_grad_sum_chk: %0d free ring beats", ring_free_q);

  a_out_room :
  assert property (out_push |-> out_push_ready)
  else $error("fsh_grad_sum_chk: beat pushed into a full output queue");

  a_verdict_room :
  assert property (verdict_push |-> verdict_push_ready && queue_valid)
  else $error("fsh_grad_sum_chk: row verdict without its row");

  a_verdict_order :
  assert property (verdict_valid |-> queue_valid)
  else $error("fsh_grad_sum_chk: verdict ahead of the row queue");

  // Word reads come from the sequencer only
  a_acc_from_seq :
  assert property (acc_rd_en |-> seq_valid_q)
  else $error("fsh_grad_sum_chk: word read with no row in the sequencer");

endmodule

bind fsh_grad_sum fsh_grad_sum_chk #(
    .RESULT_BEATS(RESULT_BEATS)
) u_fsh_grad_sum_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ring_free_q       (ring_free_q),
    .out_push          (out_push),
    .out_push_ready    (out_push_ready),
    .verdict_push      (verdict_push),
    .verdict_push_ready(u_verdict.push_ready),
    .queue_valid       (queue_valid),
    .verdict_valid     (verdict_valid),
    .acc_rd_en         (acc_rd_en),
    .seq_valid_q       (seq_valid_q)
);
