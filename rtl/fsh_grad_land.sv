// Gradient flush row landing buffers

module fsh_grad_land
  import fsh_pkg::*;
  import fsh_grad_flush_pkg::*;
#(
    parameter int NUM_RD_PORTS = DEFAULT_NUM_RD_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Space for the next row read
    input  logic [ROW_BEATS_W-1:0] rsv_beats,
    output logic                   rsv_ok,
    output logic [  RD_PORT_W-1:0] rsv_port,
    output logic [     LAND_W-1:0] rsv_beat,
    input  logic                   rsv_en,
    input  logic [     SLOT_W-1:0] rsv_slot,

    // Direct read beats of destination rows
    input logic   [NUM_RD_PORTS-1:0] row_beat_valid,
    input dbeat_t                    row_beat      [NUM_RD_PORTS],

    // Arrival state of one slot
    input  logic [SLOT_W-1:0] query_slot,
    output logic              query_complete,
    output logic              query_err,

    // Beat reads, each frees its beat
    input  logic                  rd_en,
    input  logic [ RD_PORT_W-1:0] rd_port,
    input  logic [    LAND_W-1:0] rd_beat,
    output logic [AXI_DATA_W-1:0] rd_data,

    output logic empty
);

  localparam int FREE_W = LAND_W + 1;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              err;
  } arrival_t;

  logic [NUM_RD_PORTS-1:0][FREE_W-1:0] port_free_q;
  logic [NUM_RD_PORTS-1:0][LAND_W-1:0] port_head_q;
  logic [NUM_RD_PORTS-1:0] port_fits;
  logic [RD_PORT_W-1:0] port_next_q;
  logic [RD_PORT_W-1:0] port_pick;
  logic port_pick_any;

  logic [NUM_RD_PORTS-1:0] arrival_valid_q;
  arrival_t [NUM_RD_PORTS-1:0] arrival_q;

  logic [ROW_SLOTS-1:0][ROW_BEATS_W-1:0] slot_left_q;
  logic [ROW_SLOTS-1:0] slot_complete_q;
  logic [ROW_SLOTS-1:0] slot_err_q;

  logic [NUM_RD_PORTS-1:0][AXI_DATA_W-1:0] port_rd_data;
  logic [RD_PORT_W-1:0] rd_port_q;

  // Pick a port with room, starting from the one after the last pick
  always_comb begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      port_fits[p] = port_free_q[p] >= FREE_W'(rsv_beats);
    end
    port_pick = port_next_q;
    port_pick_any = 1'b0;
    for (int i = NUM_RD_PORTS - 1; i >= 0; i--) begin
      if (port_fits[(int'(port_next_q)+i)%NUM_RD_PORTS]) begin
        port_pick = RD_PORT_W'((int'(port_next_q) + i) % NUM_RD_PORTS);
        port_pick_any = 1'b1;
      end
    end
  end

  assign rsv_ok   = port_pick_any;
  assign rsv_port = port_pick;
  assign rsv_beat = port_head_q[port_pick];

  // Reserve at the head of the port's ring, free as the beats are read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        port_free_q[p] <= FREE_W'(LAND_BEATS);
      end
      port_head_q <= '0;
      port_next_q <= '0;
    end else begin
      for (int p = 0; p < NUM_RD_PORTS; p++) begin
        if (rsv_en && (rsv_port == RD_PORT_W'(p))) begin
          port_head_q[p] <= port_head_q[p] + LAND_W'(rsv_beats);
        end
        port_free_q[p] <= port_free_q[p] -
            ((rsv_en && (rsv_port == RD_PORT_W'(p))) ? FREE_W'(rsv_beats) : '0) +
            ((rd_en && (rd_port == RD_PORT_W'(p))) ? FREE_W'(1) : '0);
      end
      if (rsv_en) begin
        port_next_q <= (int'(rsv_port) == NUM_RD_PORTS - 1) ? '0 : rsv_port + RD_PORT_W'(1);
      end
    end
  end

  // Land the beats, one RAM per port
  for (genvar p = 0; p < NUM_RD_PORTS; p++) begin : g_port
    fsh_ram_1r1w #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(LAND_BEATS)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (row_beat_valid[p]),
        .wr_addr(row_beat[p].beat[LAND_W-1:0]),
        .wr_data(row_beat[p].data),
        .rd_en  (rd_en && (rd_port == RD_PORT_W'(p))),
        .rd_addr(rd_beat),
        .rd_data(port_rd_data[p])
    );
  end : g_port

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_port_q <= rd_port;
    end
  end

  assign rd_data = port_rd_data[rd_port_q];

  // Count arrivals per slot a cycle after the beat is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid_q <= '0;
    end else begin
      arrival_valid_q <= row_beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      if (row_beat_valid[p]) begin
        arrival_q[p].slot <= row_beat[p].tag[SLOT_W-1:0];
        arrival_q[p].err  <= row_beat[p].err;
      end
    end
  end

  // A row lands on one port, so a slot takes at most one beat a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_left_q     <= '0;
      slot_complete_q <= '0;
      slot_err_q      <= '0;
    end else begin
      for (int s = 0; s < ROW_SLOTS; s++) begin
        if (rsv_en && (rsv_slot == SLOT_W'(s))) begin
          slot_left_q[s]     <= rsv_beats;
          slot_complete_q[s] <= 1'b0;
          slot_err_q[s]      <= 1'b0;
        end else begin
          for (int p = 0; p < NUM_RD_PORTS; p++) begin
            if (arrival_valid_q[p] && (arrival_q[p].slot == SLOT_W'(s))) begin
              slot_left_q[s]     <= slot_left_q[s] - ROW_BEATS_W'(1);
              slot_complete_q[s] <= slot_left_q[s] == ROW_BEATS_W'(1);
              slot_err_q[s]      <= slot_err_q[s] | arrival_q[p].err;
            end
          end
        end
      end
    end
  end

  assign query_complete = slot_complete_q[query_slot];
  assign query_err = slot_err_q[query_slot];

  always_comb begin
    empty = 1'b1;
    for (int p = 0; p < NUM_RD_PORTS; p++) begin
      empty &= port_free_q[p] == FREE_W'(LAND_BEATS);
    end
  end

endmodule
