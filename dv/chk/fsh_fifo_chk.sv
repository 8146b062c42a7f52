// FIFO checker

module fsh_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic               push_fire;
  logic               pop_fire;
  logic [LEVEL_W-1:0] level_next;

  assign push_fire = push_valid & push_ready;
  assign pop_fire  = pop_valid & pop_ready;

  always_comb begin
    level_next = level;
    if (push_fire && !pop_fire) begin
      level_next = level + LEVEL_W'(1);
    end else if (!push_fire && pop_fire) begin
      level_next = level - LEVEL_W'(1);
    end
  end

  // Skip the first edge, which can come before any reset edge in simulation
  // verilator lint_off PROCASSINIT
  bit edge_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) edge_seen <= 1'b1;

  // Quiet outputs during reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) edge_seen && !rst_n |-> !push_ready && !pop_valid && (level == '0))
  else $error("fsh_fifo_chk: ready, valid or level set during reset");

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Occupancy bounds
  a_level_max :
  assert property (level <= LEVEL_W'(DEPTH))
  else $error("fsh_fifo_chk: level %0d above depth %0d", level, DEPTH);

  a_no_push_full :
  assert property (push_fire |-> level < LEVEL_W'(DEPTH))
  else $error("fsh_fifo_chk: push while full");

  a_valid_not_empty :
  assert property (pop_valid == (level != '0))
  else $error("fsh_fifo_chk: pop valid does not match level %0d", level);

  a_ready_not_full :
  assert property (push_ready |-> level != LEVEL_W'(DEPTH))
  else $error("fsh_fifo_chk: push ready while full");

  // Level follows the handshakes
  a_level_step :
  assert property (1'b1 |=> level == $past(level_next))
  else $error("fsh_fifo_chk: level did not follow push and pop");

  // Output held until taken
  a_pop_hold :
  assert property (pop_valid && !pop_ready |=> pop_valid && $stable(pop_data))
  else $error("fsh_fifo_chk: pop side changed while stalled");

endmodule

bind fsh_fifo fsh_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fsh_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .level     (level)
);
