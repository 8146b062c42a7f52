// Unsigned byte to FP32 conversion

module fsh_u8_to_fp32 (
    input  logic [ 7:0] value,
    output logic [31:0] fp32
);

  localparam int IN_W = 8;
  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int ZEROS_W = $clog2(IN_W);
  localparam int TOP_EXPONENT = 127 + IN_W - 1;

  logic [ZEROS_W-1:0] zeros;
  logic [IN_W-1:0] normalized;

  // find the leading one
  always_comb begin
    zeros = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (value[i]) zeros = ZEROS_W'(IN_W - 1 - i);
    end
  end

  // shift the leading one out as the hidden bit
  assign normalized = (value << zeros) << 1;

  always_comb begin
    if (value == '0) begin
      fp32 = '0;
    end else begin
      fp32 = {1'b0, EXP_W'(TOP_EXPONENT) - EXP_W'(zeros), normalized, {(FRAC_W - IN_W) {1'b0}}};
    end
  end

endmodule
