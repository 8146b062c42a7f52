// ASAP7 fakeram7_256x32 simulation model

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem[256];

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
      rd_out <= $urandom;
    end
  end

endmodule
