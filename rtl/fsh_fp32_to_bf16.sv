// FP32 to BF16 conversion

module fsh_fp32_to_bf16
  import fsh_pkg::*;
(
    input  logic [31:0] fp32,
    output logic [15:0] bf16
);

  localparam logic [7:0] EXP_MAX = '1;

  logic nan;
  logic guard;
  logic sticky;
  logic round_up;

  assign nan = fp32[30:23] == EXP_MAX && fp32[22:0] != '0;

  // Round to nearest even on the upper half. A carry out of the fraction
  // moves into the exponent, so large values overflow to infinity and the
  // largest subnormals round up to the smallest normal.
  assign guard = fp32[15];
  assign sticky = fp32[14:0] != '0;
  assign round_up = guard && (sticky || fp32[16]);

  assign bf16 = nan ? BF16_QNAN : {fp32[31], fp32[30:16] + 15'(round_up)};

endmodule
