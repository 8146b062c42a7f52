// Multiplier core with FP32 product

module fsh_fp32_mul_core
  import fsh_pkg::*;
#(
    parameter int A_SIG_W = 24,
    parameter int B_SIG_W = A_SIG_W,
    parameter bit B_CODE = 1'b0,
    parameter int STAGES = 3,
    localparam int EXP_W = 8,
    localparam int A_W = EXP_W + A_SIG_W,
    localparam int B_W = B_CODE ? B_SIG_W : EXP_W + B_SIG_W
) (
    input  logic           clk,
    input  logic           en,
    input  logic [A_W-1:0] a,
    input  logic [B_W-1:0] b,
    output logic [   31:0] product
);

  localparam int A_ZEROS_W = $clog2(A_SIG_W + 1);
  localparam int B_ZEROS_W = $clog2(B_SIG_W + 1);
  localparam int PROD_W = A_SIG_W + B_SIG_W;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int RSHIFT_MAX = SIG_W + 1;
  localparam int FRAME_W = PROD_W + RSHIFT_MAX;
  localparam int SHIFT_W = $clog2(FRAME_W + 1);
  localparam int SCALE_W = EXP_W + 2;
  localparam int BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [EXP_W-1:0] CODE_EXPONENT = EXP_W'(BIAS + B_SIG_W - 1);
  localparam logic signed [SCALE_W-1:0] COARSE_MIN = -SCALE_W'(RSHIFT_MAX);

  typedef struct packed {
    logic               sign;
    logic [EXP_W-1:0]   exponent;
    logic [A_SIG_W-2:0] fraction;
  } a_operand_t;

  typedef struct packed {
    logic               sign;
    logic [EXP_W-1:0]   exponent;
    logic [B_SIG_W-2:0] fraction;
  } b_operand_t;

  typedef struct packed {
    logic nan;
    logic infinity;
    logic zero;
  } special_t;

  typedef struct packed {
    special_t                  special;
    logic                      sign;
    logic [PROD_W-1:0]         product;
    logic signed [SCALE_W-1:0] exponent;
    logic [SHIFT_W-1:0]        shift;
    logic                      extra_allowed;
  } multiply_t;

  // Check the depth and operand widths
  if (STAGES != 2 && STAGES != 3) begin : g_stages_check
    $error("fsh_fp32_mul_core takes 2 or 3 stages, not %0d", STAGES);
  end
  if (A_SIG_W < 2 || A_SIG_W > SIG_W || B_SIG_W < 2 || B_SIG_W > SIG_W) begin : g_width_check
    $error(
        "fsh_fp32_mul_core takes significands of 2 to %0d bits, not %0d and %0d",
        SIG_W,
        A_SIG_W,
        B_SIG_W
    );
  end

  // Stage 1: multiply significands and plan the normalizing shift

  a_operand_t a_value;
  logic [A_SIG_W-1:0] a_sig;
  logic [B_SIG_W-1:0] b_sig;
  logic a_exp_max;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;
  logic b_sign;
  logic [EXP_W-1:0] a_exponent;
  logic [EXP_W-1:0] b_exponent;
  logic [A_ZEROS_W-1:0] a_zeros;
  logic [B_ZEROS_W-1:0] b_zeros;
  logic signed [SCALE_W-1:0] scale;
  logic signed [SCALE_W-1:0] limit;
  logic signed [SCALE_W-1:0] zeros;
  logic signed [SCALE_W-1:0] coarse;
  multiply_t multiply_d;
  multiply_t multiply_s1;

  assign a_value = a;
  assign a_sig = {a_value.exponent != '0, a_value.fraction};
  assign a_exp_max = a_value.exponent == EXP_MAX;
  assign a_nan = a_exp_max && a_value.fraction != '0;
  assign a_inf = a_exp_max && a_value.fraction == '0;
  assign a_zero = a_value.exponent == '0 && a_value.fraction == '0;

  // treat subnormals as exponent 1 without the hidden bit
  assign a_exponent = (a_value.exponent == '0) ? EXP_W'(1) : a_value.exponent;

  // A code is its own significand, with B_SIG_W - 1 fraction bits at a fixed
  // exponent, so it needs no normalizing before the multiply.
  if (B_CODE) begin : g_b_code
    assign b_sig = b;
    assign b_sign = 1'b0;
    assign b_nan = 1'b0;
    assign b_inf = 1'b0;
    assign b_zero = b == '0;
    assign b_exponent = CODE_EXPONENT;
  end else begin : g_b_float
    b_operand_t b_value;
    logic b_exp_max;

    assign b_value = b;
    assign b_sig = {b_value.exponent != '0, b_value.fraction};
    assign b_sign = b_value.sign;
    assign b_exp_max = b_value.exponent == EXP_MAX;
    assign b_nan = b_exp_max && b_value.fraction != '0;
    assign b_inf = b_exp_max && b_value.fraction == '0;
    assign b_zero = b_value.exponent == '0 && b_value.fraction == '0;
    assign b_exponent = (b_value.exponent == '0) ? EXP_W'(1) : b_value.exponent;
  end

  fsh_lzc #(
      .WIDTH(A_SIG_W)
  ) u_a_zeros (
      .value(a_sig),
      .count(a_zeros)
  );

  fsh_lzc #(
      .WIDTH(B_SIG_W)
  ) u_b_zeros (
      .value(b_sig),
      .count(b_zeros)
  );

  // Scale is the biased exponent when the product's top bit is set. The
  // product has the operands' leading zeros, or one more, so shift by their
  // sum now and by one more bit after the multiply if needed. Stop at
  // exponent 1, which may mean a right shift into the subnormal range.
  assign scale  = SCALE_W'(a_exponent) + SCALE_W'(b_exponent) - SCALE_W'(BIAS - 1);
  assign limit  = scale - SCALE_W'(1);
  assign zeros  = SCALE_W'(a_zeros) + SCALE_W'(b_zeros);
  assign coarse = (limit < zeros) ? limit : zeros;

  always_comb begin
    multiply_d.special.nan = a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    multiply_d.special.infinity = a_inf || b_inf;
    multiply_d.special.zero = a_zero || b_zero;
    multiply_d.sign = a_value.sign ^ b_sign;
    multiply_d.product = a_sig * b_sig;
    multiply_d.exponent = scale - coarse;
    multiply_d.shift = (coarse < COARSE_MIN) ? '0 : SHIFT_W'(coarse + SCALE_W'(RSHIFT_MAX));
    multiply_d.extra_allowed = zeros < limit;
  end

  always_ff @(posedge clk) begin
    if (en) multiply_s1 <= multiply_d;
  end

  // Normalize and round, in one stage or two

  logic [31:0] product_d;
  logic [31:0] product_q;

  fsh_fp32_round #(
      .PROD_W     (PROD_W),
      .ROUND_STAGE(STAGES == 3)
  ) u_round (
      .clk          (clk),
      .en           (en),
      .nan          (multiply_s1.special.nan),
      .infinity     (multiply_s1.special.infinity),
      .zero         (multiply_s1.special.zero),
      .sign         (multiply_s1.sign),
      .product      (multiply_s1.product),
      .exponent     (multiply_s1.exponent),
      .shift        (multiply_s1.shift),
      .extra_allowed(multiply_s1.extra_allowed),
      .result       (product_d)
  );

  always_ff @(posedge clk) begin
    if (en) product_q <= product_d;
  end

  assign product = product_q;

endmodule
