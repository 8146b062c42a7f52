// Offset fetch checker

module fsh_idx_off_chk
  import fsh_pkg::*;
  import fsh_idx_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        resp_mine,
    input cresp_t                      resp,
    input logic   [    OFF_RING_W-1:0] resp_slot,
    input logic   [OFF_RING_DEPTH-1:0] ring_valid,
    input logic   [    OFF_FREE_W-1:0] off_free_q,
    input logic   [    OFF_RING_W-1:0] off_alloc_ptr_q,
    input logic                        off_issue_q1,
    input logic                        off_creq_push_ready,
    input logic   [               1:0] ring_retire_valid,
    input logic   [    OFF_RING_W-1:0] ring_retire_slot   [2]
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Entries counted free are exactly those after the allocation pointer, in ring order
  logic [OFF_RING_DEPTH-1:0] free_expect;

  always_comb begin
    free_expect = '0;
    for (int i = 0; i < OFF_RING_DEPTH; i++) begin
      if (OFF_FREE_W'(i) < off_free_q) begin
        free_expect[OFF_RING_W'(off_alloc_ptr_q+OFF_RING_W'(i))] = 1'b1;
      end
    end
  end

  a_free_in_order :
  assert property ((free_expect & ring_valid) == '0)
  else $error("fsh_idx_off_chk: an entry counted free still holds offsets");

  a_free_max :
  assert property (off_free_q <= OFF_FREE_W'(OFF_RING_DEPTH))
  else $error("fsh_idx_off_chk: %0d free ring entries", off_free_q);

  // Offset reads are single beats landing in empty entries
  a_single_beat :
  assert property (resp_mine |-> resp.last && !ring_valid[resp_slot])
  else
    $error(
        "fsh_idx_off_chk: offset beat for entry %0d is not a lone beat into an empty entry",
        resp_slot
    );

  a_creq_room :
  assert property (off_issue_q1 |-> off_creq_push_ready)
  else $error("fsh_idx_off_chk: offset read pushed into a full FIFO");

  // The walker retires only entries that have arrived
  for (genvar r = 0; r < 2; r++) begin : g_retire
    a_retire_valid :
    assert property (ring_retire_valid[r] |-> ring_valid[ring_retire_slot[r]])
    else $error("fsh_idx_off_chk: retired entry %0d has not arrived", ring_retire_slot[r]);
  end

endmodule

bind fsh_idx_off fsh_idx_off_chk u_fsh_idx_off_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .resp_mine          (resp_mine),
    .resp               (resp),
    .resp_slot          (resp_slot),
    .ring_valid         (ring_valid),
    .off_free_q         (off_free_q),
    .off_alloc_ptr_q    (off_alloc_ptr_q),
    .off_issue_q1       (off_issue_q1),
    .off_creq_push_ready(off_creq_push_ready),
    .ring_retire_valid  (ring_retire_valid),
    .ring_retire_slot   (ring_retire_slot)
);
