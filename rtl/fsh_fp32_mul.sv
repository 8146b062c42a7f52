// FP32 multiplier

module fsh_fp32_mul
  import fsh_pkg::*;
(
    input  logic        clk,
    input  logic        en,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] product
);

  localparam int STAGES = 3;

  if (STAGES != FP_MUL_STAGES) begin : g_depth_check
    $error("fsh_fp32_mul has %0d stages, fsh_pkg expects %0d", STAGES, FP_MUL_STAGES);
  end

  // Normalize and round in separate stages
  fsh_fp32_mul_core #(
      .A_SIG_W(24),
      .B_SIG_W(24),
      .STAGES (STAGES)
  ) u_core (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .product(product)
  );

endmodule
