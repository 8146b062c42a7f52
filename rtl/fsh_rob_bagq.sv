// Reorder buffer bag queue

module fsh_rob_bagq
  import fsh_pkg::*;
#(
    parameter int DEPTH = ROB_BAG_QUEUE
) (
    input logic clk,
    input logic rst_n,

    input  logic push_valid,
    output logic push_ready,
    input  bag_t push_bag,

    output logic pop_valid,
    input  logic pop_ready,
    output bag_t pop_bag
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int OUT_W = 2;
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  // Stored entries
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] stored_d;
  logic push_ready_q;
  logic push_fire;
  logic read_fire;
  logic read_q1;
  bag_t read_bag;

  // Output head and spill registers
  logic head_valid_q;
  bag_t head_bag_q;
  logic spill_valid_q;
  bag_t spill_bag_q;
  logic pop_fire;
  logic [OUT_W-1:0] out_level;

  assign push_fire = push_valid && push_ready_q;
  assign pop_fire = head_valid_q && pop_ready;

  // Read ahead while the output registers have room, counting the pop of this cycle
  assign out_level = OUT_W'(head_valid_q) + OUT_W'(spill_valid_q) + OUT_W'(read_q1) -
                     OUT_W'(pop_fire);
  assign read_fire = (stored_q != '0) && (out_level < OUT_W'(2));

  assign stored_d = stored_q + COUNT_W'(push_fire) - COUNT_W'(read_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      push_ready_q <= 1'b0;
      read_q1      <= 1'b0;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      end
      if (read_fire) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end
      stored_q     <= stored_d;
      push_ready_q <= (stored_d != COUNT_FULL);
      read_q1      <= read_fire;
    end
  end

  fsh_ram_1r1w #(
      .WIDTH($bits(bag_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push_fire),
      .wr_addr(wr_ptr_q),
      .wr_data(push_bag),
      .rd_en  (read_fire),
      .rd_addr(rd_ptr_q),
      .rd_data(read_bag)
  );

  // Move the read bag into the head, or into the spill register behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spill_valid_q <= 1'b0;
    end else begin
      if (!head_valid_q || pop_fire) begin
        head_valid_q  <= spill_valid_q || read_q1;
        spill_valid_q <= spill_valid_q && read_q1;
      end else if (read_q1) begin
        spill_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!head_valid_q || pop_fire) begin
      if (spill_valid_q) begin
        head_bag_q <= spill_bag_q;
      end else if (read_q1) begin
        head_bag_q <= read_bag;
      end
      if (spill_valid_q && read_q1) begin
        spill_bag_q <= read_bag;
      end
    end else if (read_q1) begin
      spill_bag_q <= read_bag;
    end
  end

  assign push_ready = push_ready_q;
  assign pop_valid  = head_valid_q;
  assign pop_bag    = head_bag_q;

endmodule
