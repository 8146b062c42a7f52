// Gradient flush row slots and pending writes

module fsh_grad_wtab
  import fsh_pkg::*;
  import fsh_grad_flush_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot allocation at read issue
    input  logic                       alloc_en,
    input  logic [GRAD_TAG_ADDR_W-1:0] alloc_addr,
    output logic [           SLOT_W:0] alloc_ptr,
    output logic                       alloc_full,

    // Address compare of the next read
    input  logic [GRAD_TAG_ADDR_W-1:0] cmp_addr,
    output logic                       cmp_match,
    output logic [         SLOT_W-1:0] cmp_slot,

    // Slot a held read waits for
    input  logic [SLOT_W-1:0] hold_slot,
    output logic              hold_live,

    // Row outcome: dropped, or handed to the output writer
    input  logic              retire_en,
    input  logic [SLOT_W-1:0] retire_slot,
    input  logic              write_en,
    input  logic [SLOT_W-1:0] write_slot,
    output logic              write_ready,

    // Every B response of the oldest pending row has arrived
    input logic ow_grad_row_done,

    output logic empty
);

  // The output writer holds at most WR_OUTSTANDING bursts and its queue
  localparam int WRITES_MAX = 64;
  localparam int WRITE_LEVEL_W = $clog2(WRITES_MAX + 1);

  logic [ROW_SLOTS-1:0][GRAD_TAG_ADDR_W-1:0] slot_addr_q;
  logic [ROW_SLOTS-1:0] slot_live_q;
  logic [SLOT_W:0] alloc_ptr_q;
  logic [SLOT_W:0] release_ptr_q;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SLOT_W-1:0] release_slot;
  logic release_go;
  logic [ROW_SLOTS-1:0] slot_hit;

  // Pending row writes in hand-over order
  logic pending_valid;
  logic [SLOT_W-1:0] pending_slot;
  logic pending_ready;
  // The level is read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WRITE_LEVEL_W-1:0] pending_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic done_slot_en;

  assign alloc_slot   = alloc_ptr_q[SLOT_W-1:0];
  assign release_slot = release_ptr_q[SLOT_W-1:0];

  fsh_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(WRITES_MAX)
  ) u_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_en),
      .push_ready(pending_ready),
      .push_data (write_slot),
      .pop_valid (pending_valid),
      .pop_ready (ow_grad_row_done),
      .pop_data  (pending_slot),
      .level     (pending_level)
  );

  assign write_ready  = pending_ready;
  assign done_slot_en = ow_grad_row_done & pending_valid;

  // Release slots in allocation order once their rows are finished
  assign release_go   = (release_ptr_q != alloc_ptr_q) && !slot_live_q[release_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q   <= '0;
      release_ptr_q <= '0;
    end else begin
      if (alloc_en) begin
        alloc_ptr_q <= alloc_ptr_q + (SLOT_W + 1)'(1);
      end
      if (release_go) begin
        release_ptr_q <= release_ptr_q + (SLOT_W + 1)'(1);
      end
    end
  end

  // Track live slots. A slot is live from its read to its last B response,
  // or to the decision that its row is not written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live_q <= '0;
    end else begin
      for (int s = 0; s < ROW_SLOTS; s++) begin
        if (alloc_en && (alloc_slot == SLOT_W'(s))) begin
          slot_live_q[s] <= 1'b1;
        end else if ((retire_en && (retire_slot == SLOT_W'(s))) ||
                     (done_slot_en && (pending_slot == SLOT_W'(s)))) begin
          slot_live_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ROW_SLOTS; s++) begin
      if (alloc_en && (alloc_slot == SLOT_W'(s))) begin
        slot_addr_q[s] <= alloc_addr;
      end
    end
  end

  // Compare the next read with every live slot. Live slots hold distinct
  // addresses, so at most one matches.
  always_comb begin
    cmp_slot = '0;
    for (int s = 0; s < ROW_SLOTS; s++) begin
      slot_hit[s] = slot_live_q[s] && (slot_addr_q[s] == cmp_addr);
      if (slot_hit[s]) begin
        cmp_slot = cmp_slot | SLOT_W'(s);
      end
    end
  end

  assign cmp_match = |slot_hit;
  assign hold_live = slot_live_q[hold_slot];

  assign alloc_ptr = alloc_ptr_q;
  assign alloc_full = (alloc_ptr_q[SLOT_W] != release_ptr_q[SLOT_W]) &&
      (alloc_slot == release_slot);
  assign empty = (alloc_ptr_q == release_ptr_q);

endmodule
