// Flop FIFO

module fsh_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] LEVEL_FULL = LEVEL_W'(DEPTH);

  // Keep entries in a packed array so synthesis builds flops, not a RAM
  logic [DEPTH-1:0][WIDTH-1:0] fifo_mem_q;
  logic [PTR_W-1:0] fifo_wr_ptr_q;
  logic [PTR_W-1:0] fifo_rd_ptr_q;
  logic [LEVEL_W-1:0] fifo_level_d;
  logic [LEVEL_W-1:0] fifo_level_q;
  logic fifo_push_ready_q;
  logic fifo_pop_valid_q;
  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid & fifo_push_ready_q;
  assign pop_fire  = fifo_pop_valid_q & pop_ready;

  // Track occupancy
  always_comb begin
    fifo_level_d = fifo_level_q;
    if (push_fire && !pop_fire) begin
      fifo_level_d = fifo_level_q + LEVEL_W'(1);
    end else if (!push_fire && pop_fire) begin
      fifo_level_d = fifo_level_q - LEVEL_W'(1);
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q     <= '0;
      fifo_rd_ptr_q     <= '0;
      fifo_level_q      <= '0;
      fifo_push_ready_q <= 1'b0;
      fifo_pop_valid_q  <= 1'b0;
    end else begin
      if (push_fire) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == PTR_LAST) ? '0 : fifo_wr_ptr_q + PTR_W'(1);
      end
      if (pop_fire) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == PTR_LAST) ? '0 : fifo_rd_ptr_q + PTR_W'(1);
      end
      fifo_level_q      <= fifo_level_d;
      fifo_push_ready_q <= (fifo_level_d != LEVEL_FULL);
      fifo_pop_valid_q  <= (fifo_level_d != '0);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push_fire) begin
      fifo_mem_q[fifo_wr_ptr_q] <= push_data;
    end
  end

  assign push_ready = fifo_push_ready_q;
  assign pop_valid  = fifo_pop_valid_q;
  assign pop_data   = fifo_mem_q[fifo_rd_ptr_q];
  assign level      = fifo_level_q;

endmodule
