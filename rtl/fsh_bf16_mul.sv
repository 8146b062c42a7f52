// BF16 multiplier with FP32 product

module fsh_bf16_mul
  import fsh_pkg::*;
(
    input  logic        clk,
    input  logic        en,
    input  logic [15:0] a,
    input  logic [15:0] b,
    output logic [31:0] product
);

  localparam int STAGES = 2;

  if (STAGES != BF16_MUL_STAGES) begin : g_depth_check
    $error("fsh_bf16_mul has %0d stages, fsh_pkg expects %0d", STAGES, BF16_MUL_STAGES);
  end

  // Normalize and round in one stage
  fsh_fp32_mul_core #(
      .A_SIG_W(8),
      .B_SIG_W(8),
      .STAGES (STAGES)
  ) u_core (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .product(product)
  );

endmodule
