// FP32 by unsigned byte multiplier

module fsh_fp32_u8_mul
  import fsh_pkg::*;
(
    input  logic        clk,
    input  logic        en,
    input  logic [31:0] a,
    input  logic [ 7:0] code,
    output logic [31:0] product
);

  localparam int STAGES = 3;

  if (STAGES != FP_MUL_STAGES) begin : g_depth_check
    $error("fsh_fp32_u8_mul has %0d stages, fsh_pkg expects %0d", STAGES, FP_MUL_STAGES);
  end

  // Normalize and round in separate stages, as fsh_fp32_mul does
  fsh_fp32_mul_core #(
      .A_SIG_W(24),
      .B_SIG_W(8),
      .B_CODE (1'b1),
      .STAGES (STAGES)
  ) u_core (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (code),
      .product(product)
  );

endmodule
