// Multiplier core with FP32 product

module fsh_fp32_mul_core
  import fsh_pkg::*;
#(
    parameter int IN_FRAC_W = 23,
    parameter int STAGES = 3,
    localparam int EXP_W = 8,
    localparam int IN_W = 1 + EXP_W + IN_FRAC_W
) (
    input  logic            clk,
    input  logic            en,
    input  logic [IN_W-1:0] a,
    input  logic [IN_W-1:0] b,
    output logic [    31:0] product
);

  localparam int IN_SIG_W = IN_FRAC_W + 1;
  localparam int ZEROS_W = 5;
  localparam int PROD_W = 2 * IN_SIG_W;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int RSHIFT_MAX = SIG_W + 1;
  localparam int FRAME_W = PROD_W + RSHIFT_MAX;
  localparam int SHIFT_W = $clog2(FRAME_W + 1);
  localparam int SCALE_W = EXP_W + 2;
  localparam int BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic signed [SCALE_W-1:0] COARSE_MIN = -SCALE_W'(RSHIFT_MAX);

  typedef struct packed {
    logic                 sign;
    logic [EXP_W-1:0]     exponent;
    logic [IN_FRAC_W-1:0] fraction;
  } operand_t;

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

  // Check the depth and operand width
  if (STAGES != 2 && STAGES != 3) begin : g_stages_check
    $error("fsh_fp32_mul_core takes 2 or 3 stages, not %0d", STAGES);
  end
  if (IN_FRAC_W < 1 || IN_FRAC_W > FRAC_W) begin : g_width_check
    $error("fsh_fp32_mul_core takes 1 to %0d fraction bits, not %0d", FRAC_W, IN_FRAC_W);
  end

  // Pad with ones so an all-zero value counts IN_SIG_W
  function automatic logic [ZEROS_W-1:0] leading_zeros(input logic [IN_SIG_W-1:0] value);
    logic [31:0] bits;
    logic [ZEROS_W-1:0] count;
    bits = {value, {(32 - IN_SIG_W) {1'b1}}};
    count[4] = bits[31:16] == '0;
    if (count[4]) bits = bits << 16;
    count[3] = bits[31:24] == '0;
    if (count[3]) bits = bits << 8;
    count[2] = bits[31:28] == '0;
    if (count[2]) bits = bits << 4;
    count[1] = bits[31:30] == '0;
    if (count[1]) bits = bits << 2;
    count[0] = !bits[31];
    return count;
  endfunction

  // Stage 1: multiply significands and plan the normalizing shift

  operand_t a_value;
  operand_t b_value;
  logic [IN_SIG_W-1:0] a_sig;
  logic [IN_SIG_W-1:0] b_sig;
  logic a_exp_max;
  logic b_exp_max;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic a_zero;
  logic b_zero;
  logic [EXP_W-1:0] a_exponent;
  logic [EXP_W-1:0] b_exponent;
  logic signed [SCALE_W-1:0] scale;
  logic signed [SCALE_W-1:0] limit;
  logic signed [SCALE_W-1:0] zeros;
  logic signed [SCALE_W-1:0] coarse;
  multiply_t multiply_d;
  multiply_t multiply_s1;

  assign a_value = a;
  assign b_value = b;
  assign a_sig = {a_value.exponent != '0, a_value.fraction};
  assign b_sig = {b_value.exponent != '0, b_value.fraction};

  assign a_exp_max = a_value.exponent == EXP_MAX;
  assign b_exp_max = b_value.exponent == EXP_MAX;
  assign a_nan = a_exp_max && a_value.fraction != '0;
  assign b_nan = b_exp_max && b_value.fraction != '0;
  assign a_inf = a_exp_max && a_value.fraction == '0;
  assign b_inf = b_exp_max && b_value.fraction == '0;
  assign a_zero = a_value.exponent == '0 && a_value.fraction == '0;
  assign b_zero = b_value.exponent == '0 && b_value.fraction == '0;

  // treat subnormals as exponent 1 without the hidden bit
  assign a_exponent = (a_value.exponent == '0) ? EXP_W'(1) : a_value.exponent;
  assign b_exponent = (b_value.exponent == '0) ? EXP_W'(1) : b_value.exponent;

  // Scale is the biased exponent when the product's top bit is set. The
  // product has the operands' leading zeros, or one more, so shift by their
  // sum now and by one more bit after the multiply if needed. Stop at
  // exponent 1, which may mean a right shift into the subnormal range.
  assign scale = SCALE_W'(a_exponent) + SCALE_W'(b_exponent) - SCALE_W'(BIAS - 1);
  assign limit = scale - SCALE_W'(1);
  assign zeros = SCALE_W'(leading_zeros(a_sig)) + SCALE_W'(leading_zeros(b_sig));
  assign coarse = (limit < zeros) ? limit : zeros;

  always_comb begin
    multiply_d.special.nan = a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    multiply_d.special.infinity = a_inf || b_inf;
    multiply_d.special.zero = a_zero || b_zero;
    multiply_d.sign = a_value.sign ^ b_value.sign;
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
