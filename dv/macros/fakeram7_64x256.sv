// ASAP7 fakeram7_64x256 simulation model

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int CHUNKS = 8;

  logic [255:0] mem[64];

  // Write the whole word, or read it. The output is left undefined after a
  // cycle without a read, and random data stands for it so that a user that
  // expects it to hold fails in two-state simulation.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        rd_out[chunk*32+:32] <= $urandom;
      end
    end
  end

endmodule
