// RAM-backed queue

module fsh_idx_queue #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+5)-1:0] level
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int LEVEL_W = $clog2(DEPTH + 5);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);

  logic [      PTR_W-1:0] queue_wr_ptr_q;
  logic [      PTR_W-1:0] queue_rd_ptr_q;
  logic [    COUNT_W-1:0] queue_stored_q;
  logic [    COUNT_W-1:0] queue_stored_d;
  logic                   queue_push_ready_q;
  logic                   queue_read_q1;
  logic [      WIDTH-1:0] queue_rd_data;
  logic [OUT_LEVEL_W-1:0] out_level;
  logic                   push_fire;
  logic                   read_fire;

  assign push_fire = push_valid & queue_push_ready_q;

  // Read an entry written in an earlier cycle while the output FIFO has room for it
  assign read_fire = (queue_stored_q != '0) &&
      ((out_level + OUT_LEVEL_W'(queue_read_q1)) < OUT_LEVEL_W'(OUT_DEPTH));

  assign queue_stored_d = queue_stored_q + COUNT_W'(push_fire) - COUNT_W'(read_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q     <= '0;
      queue_rd_ptr_q     <= '0;
      queue_stored_q     <= '0;
      queue_push_ready_q <= 1'b0;
      queue_read_q1      <= 1'b0;
    end else begin
      if (push_fire) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + PTR_W'(1);
      end
      if (read_fire) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + PTR_W'(1);
      end
      queue_stored_q     <= queue_stored_d;
      queue_push_ready_q <= (queue_stored_d != COUNT_W'(DEPTH));
      queue_read_q1      <= read_fire;
    end
  end

  fsh_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push_fire),
      .wr_addr(queue_wr_ptr_q),
      .wr_data(push_data),
      .rd_en  (read_fire),
      .rd_addr(queue_rd_ptr_q),
      .rd_data(queue_rd_data)
  );

  // Output FIFO
  fsh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_read_q1),
      .push_ready(),
      .push_data (queue_rd_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .level     (out_level)
  );

  assign push_ready = queue_push_ready_q;
  assign level = LEVEL_W'(queue_stored_q) + LEVEL_W'(queue_read_q1) + LEVEL_W'(out_level);

endmodule
