// FP8 to FP32 conversion

module fsh_fp8_to_fp32
  import fsh_pkg::*;
(
    input  logic        e5m2,
    input  logic [ 7:0] fp8,
    output logic [31:0] fp32
);

  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int IN_EXP_W = 5;
  localparam int IN_FRAC_W = 3;
  localparam logic [EXP_W-1:0] E4M3_REBIAS = EXP_W'(127 - 7);
  localparam logic [EXP_W-1:0] E5M2_REBIAS = EXP_W'(127 - 15);
  localparam logic [IN_EXP_W-1:0] E5M2_EXP_MAX = '1;
  localparam logic [6:0] E4M3_NAN = '1;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  logic sign;
  logic [IN_EXP_W-1:0] exponent;
  logic [IN_FRAC_W-1:0] fraction;
  logic [EXP_W-1:0] rebias;
  logic [1:0] zeros;
  logic [IN_FRAC_W-1:0] normalized;
  logic nan;
  logic infinite;

  // Split the fields, padding the E5M2 fraction to three bits
  assign sign = fp8[7];
  assign exponent = e5m2 ? fp8[6:2] : {1'b0, fp8[6:3]};
  assign fraction = e5m2 ? {fp8[1:0], 1'b0} : fp8[2:0];
  assign rebias = e5m2 ? E5M2_REBIAS : E4M3_REBIAS;

  // Find the leading one of a subnormal fraction
  always_comb begin
    casez (fraction)
      3'b1??:  zeros = 2'd0;
      3'b01?:  zeros = 2'd1;
      default: zeros = 2'd2;
    endcase
  end

  // Shift the leading one out as the hidden bit
  assign normalized = (fraction << zeros) << 1;

  // E4M3 has no infinity and one NaN code a sign
  assign nan = e5m2 ? (exponent == E5M2_EXP_MAX && fraction != '0) : (fp8[6:0] == E4M3_NAN);
  assign infinite = e5m2 && exponent == E5M2_EXP_MAX && fraction == '0;

  always_comb begin
    if (nan) begin
      fp32 = FP32_QNAN;
    end else if (infinite) begin
      fp32 = {sign, EXP_MAX, FRAC_W'(0)};
    end else if (exponent != '0) begin
      fp32 = {sign, EXP_W'(exponent) + rebias, fraction, {(FRAC_W - IN_FRAC_W) {1'b0}}};
    end else if (fraction != '0) begin
      fp32 = {sign, rebias - EXP_W'(zeros), normalized, {(FRAC_W - IN_FRAC_W) {1'b0}}};
    end else begin
      fp32 = {sign, 31'(0)};
    end
  end

endmodule
