// FP16 to FP32 conversion

module fsh_fp16_to_fp32
  import fsh_pkg::*;
(
    input  logic [15:0] fp16,
    output logic [31:0] fp32
);

  localparam int IN_EXP_W = 5;
  localparam int IN_FRAC_W = 10;
  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int ZEROS_W = $clog2(IN_FRAC_W);
  localparam int REBIAS = 127 - 15;
  localparam logic [IN_EXP_W-1:0] IN_EXP_MAX = '1;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  typedef struct packed {
    logic                 sign;
    logic [IN_EXP_W-1:0]  exponent;
    logic [IN_FRAC_W-1:0] fraction;
  } fp16_t;

  fp16_t value;
  logic [ZEROS_W-1:0] zeros;
  logic [IN_FRAC_W-1:0] normalized;

  assign value = fp16;

  // find the leading one of a subnormal fraction
  always_comb begin
    zeros = '0;
    for (int i = 0; i < IN_FRAC_W; i++) begin
      if (value.fraction[i]) zeros = ZEROS_W'(IN_FRAC_W - 1 - i);
    end
  end

  // shift the leading one out as the hidden bit
  assign normalized = (value.fraction << zeros) << 1;

  always_comb begin
    if (value.exponent == IN_EXP_MAX) begin
      fp32 = (value.fraction != '0) ? FP32_QNAN : {value.sign, EXP_MAX, FRAC_W'(0)};
    end else if (value.exponent != '0) begin
      fp32 = {
        value.sign,
        EXP_W'(value.exponent) + EXP_W'(REBIAS),
        value.fraction,
        {(FRAC_W - IN_FRAC_W) {1'b0}}
      };
    end else if (value.fraction != '0) begin
      fp32 = {
        value.sign, EXP_W'(REBIAS) - EXP_W'(zeros), normalized, {(FRAC_W - IN_FRAC_W) {1'b0}}
      };
    end else begin
      fp32 = {value.sign, 31'(0)};
    end
  end

endmodule
