// Two-entry skid buffer

module fsh_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             skid_in_ready_q;
  logic             skid_out_valid_d;
  logic             skid_out_valid_q;
  logic             skid_out_load;
  logic [WIDTH-1:0] skid_out_data_q;
  logic             skid_hold_valid_d;
  logic             skid_hold_valid_q;
  logic             skid_hold_load;
  logic [WIDTH-1:0] skid_hold_data_q;
  logic             in_fire;

  assign in_fire = in_valid & skid_in_ready_q;

  // Refill the output stage when it empties or drains
  assign skid_out_load = ~skid_out_valid_q | out_ready;

  // Park an accepted entry while the output stalls
  assign skid_hold_load = in_fire & ~skid_out_load;

  // Next occupancy
  always_comb begin
    skid_out_valid_d  = skid_out_valid_q;
    skid_hold_valid_d = skid_hold_valid_q;
    if (skid_out_load) begin
      skid_out_valid_d  = skid_hold_valid_q | in_fire;
      skid_hold_valid_d = 1'b0;
    end else if (skid_hold_load) begin
      skid_hold_valid_d = 1'b1;
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_in_ready_q   <= 1'b0;
      skid_out_valid_q  <= 1'b0;
      skid_hold_valid_q <= 1'b0;
    end else begin
      skid_in_ready_q   <= ~skid_hold_valid_d;
      skid_out_valid_q  <= skid_out_valid_d;
      skid_hold_valid_q <= skid_hold_valid_d;
    end
  end

  // Data stages
  always_ff @(posedge clk) begin
    if (skid_out_load && (skid_hold_valid_q || in_fire)) begin
      skid_out_data_q <= skid_hold_valid_q ? skid_hold_data_q : in_data;
    end
    if (skid_hold_load) begin
      skid_hold_data_q <= in_data;
    end
  end

  assign in_ready  = skid_in_ready_q;
  assign out_valid = skid_out_valid_q;
  assign out_data  = skid_out_data_q;

endmodule
