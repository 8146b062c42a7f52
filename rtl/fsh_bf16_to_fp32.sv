// BF16 to FP32 conversion

module fsh_bf16_to_fp32
  import fsh_pkg::*;
(
    input  logic [15:0] bf16,
    output logic [31:0] fp32
);

  localparam logic [7:0] EXP_MAX = '1;

  logic nan;

  assign nan  = bf16[14:7] == EXP_MAX && bf16[6:0] != '0;
  assign fp32 = nan ? FP32_QNAN : {bf16, 16'h0000};

endmodule
