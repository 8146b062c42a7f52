// Gradient flush landing buffer checker

module fsh_grad_land_chk
  import fsh_pkg::*;
  import fsh_grad_flush_pkg::*;
#(
    parameter int NUM_RD_PORTS = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     rsv_en,
    input logic                                     rsv_ok,
    input logic [NUM_RD_PORTS-1:0][       LAND_W:0] port_free_q,
    input logic [NUM_RD_PORTS-1:0]                  arrival_valid_q,
    input logic [NUM_RD_PORTS-1:0][       SLOT_W:0] arrival_q,
    input logic [   ROW_SLOTS-1:0][ROW_BEATS_W-1:0] slot_left_q,
    input logic                                     rd_en,
    input logic [   RD_PORT_W-1:0]                  rd_port
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Slot above the error bit of each arrival
  logic [NUM_RD_PORTS-1:0][SLOT_W-1:0] arrival_slot;

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_slot
    assign arrival_slot[p] = arrival_q[p][SLOT_W:1];
  end : g_slot

  // Space is reserved before each read and freed once per beat read
  a_reserve_room :
  assert property (rsv_en |-> rsv_ok)
  else $error("fsh_grad_land_chk: read issued without landing space");

  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_port
    a_free_bound :
    assert property (port_free_q[p] <= (LAND_W + 1)'(LAND_BEATS))
    else $error("fsh_grad_land_chk: port %0d has %0d free beats", p, port_free_q[p]);

    a_read_reserved :
    assert property (rd_en && (rd_port == RD_PORT_W'(p)) |-> port_free_q[p] != (LAND_W + 1)'(LAND_BEATS))
    else $error("fsh_grad_land_chk: read of port %0d with nothing landed", p);

    // No beat beyond the ones its row asked for
    a_beat_expected :
    assert property (arrival_valid_q[p] |-> slot_left_q[arrival_slot[p]] != '0)
    else $error("fsh_grad_land_chk: extra beat for slot %0d on port %0d", arrival_slot[p], p);
  end : g_port

  if (NUM_RD_PORTS > 1) begin : g_ports
    a_slot_one_port :
    assert property (&arrival_valid_q |-> arrival_slot[0] != arrival_slot[1])
    else $error("fsh_grad_land_chk: beats for slot %0d on both ports", arrival_slot[0]);
  end : g_ports

endmodule

bind fsh_grad_land fsh_grad_land_chk #(
    .NUM_RD_PORTS(NUM_RD_PORTS)
) u_fsh_grad_land_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rsv_en         (rsv_en),
    .rsv_ok         (rsv_ok),
    .port_free_q    (port_free_q),
    .arrival_valid_q(arrival_valid_q),
    .arrival_q      (arrival_q),
    .slot_left_q    (slot_left_q),
    .rd_en          (rd_en),
    .rd_port        (rd_port)
);
