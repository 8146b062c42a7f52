// Gradient flush slot table checker

module fsh_grad_wtab_chk
  import fsh_pkg::*;
  import fsh_grad_flush_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            alloc_en,
    input logic                                            alloc_full,
    input logic [GRAD_TAG_ADDR_W-1:0]                      alloc_addr,
    input logic [         SLOT_W-1:0]                      alloc_slot,
    input logic [      ROW_SLOTS-1:0]                      slot_live_q,
    input logic [      ROW_SLOTS-1:0][GRAD_TAG_ADDR_W-1:0] slot_addr_q,
    input logic                                            retire_en,
    input logic [         SLOT_W-1:0]                      retire_slot,
    input logic                                            write_en,
    input logic [         SLOT_W-1:0]                      write_slot,
    input logic                                            write_ready,
    input logic                                            ow_grad_row_done,
    input logic                                            pending_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [ROW_SLOTS-1:0] same_addr;
  logic [ROW_SLOTS-1:0] decided_q;

  always_comb begin
    for (int s = 0; s < ROW_SLOTS; s++) begin
      same_addr[s] = slot_live_q[s] && (slot_addr_q[s] == alloc_addr);
    end
  end

  // Rows decided once between allocation and release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= '0;
    end else begin
      for (int s = 0; s < ROW_SLOTS; s++) begin
        if (alloc_en && (alloc_slot == SLOT_W'(s))) begin
          decided_q[s] <= 1'b0;
        end else if ((retire_en && (retire_slot == SLOT_W'(s))) ||
                     (write_en && (write_slot == SLOT_W'(s)))) begin
          decided_q[s] <= 1'b1;
        end
      end
    end
  end

  // A row is read only when no earlier row of its address is live, so never
  // while a write to it waits for its B response
  a_read_after_write :
  assert property (alloc_en |-> same_addr == '0)
  else $error("fsh_grad_wtab_chk: read of row %h while slot %b holds it", alloc_addr, same_addr);

  a_alloc_room :
  assert property (alloc_en |-> !alloc_full && !slot_live_q[alloc_slot])
  else $error("fsh_grad_wtab_chk: slot %0d allocated while in use", alloc_slot);

  a_retire_live :
  assert property (retire_en |-> slot_live_q[retire_slot] && !decided_q[retire_slot])
  else $error("fsh_grad_wtab_chk: row %0d dropped while free or already decided", retire_slot);

  a_write_live :
  assert property (write_en |-> slot_live_q[write_slot] && !decided_q[write_slot])
  else $error("fsh_grad_wtab_chk: row %0d written while free or already decided", write_slot);

  a_decide_two :
  assert property (retire_en && write_en |-> retire_slot != write_slot)
  else $error("fsh_grad_wtab_chk: row %0d dropped and written in one cycle", write_slot);

  a_write_room :
  assert property (write_en |-> write_ready)
  else $error("fsh_grad_wtab_chk: row write with the pending table full");

  a_done_pending :
  assert property (ow_grad_row_done |-> pending_valid)
  else $error("fsh_grad_wtab_chk: row done with no row write pending");

endmodule

bind fsh_grad_wtab fsh_grad_wtab_chk u_fsh_grad_wtab_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_en        (alloc_en),
    .alloc_full      (alloc_full),
    .alloc_addr      (alloc_addr),
    .alloc_slot      (alloc_slot),
    .slot_live_q     (slot_live_q),
    .slot_addr_q     (slot_addr_q),
    .retire_en       (retire_en),
    .retire_slot     (retire_slot),
    .write_en        (write_en),
    .write_slot      (write_slot),
    .write_ready     (write_ready),
    .ow_grad_row_done(ow_grad_row_done),
    .pending_valid   (pending_valid)
);
