// FP32 adder

module fsh_fp32_add
  import fsh_pkg::*;
(
    input  logic        clk,
    input  logic        en,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] sum
);

  localparam int STAGES = 4;
  localparam int EXP_W = 8;
  localparam int FRAC_W = 23;
  localparam int SIG_W = FRAC_W + 1;
  localparam int EXT_W = SIG_W + 3;
  localparam int SHIFT_MAX = EXT_W - 1;
  localparam int SHIFT_W = $clog2(SHIFT_MAX + 1);
  localparam int COUNT_W = $clog2(EXT_W + 1);
  localparam int WIDE_W = SIG_W + SHIFT_MAX;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  typedef struct packed {
    logic              sign;
    logic [EXP_W-1:0]  exponent;
    logic [FRAC_W-1:0] fraction;
  } fp32_t;

  typedef struct packed {
    logic nan;
    logic infinity;
    logic infinity_sign;
  } special_t;

  typedef struct packed {
    special_t           special;
    logic               sign;
    logic               subtract;
    logic [EXP_W-1:0]   exponent;
    logic [SIG_W-1:0]   larger;
    logic [SIG_W-1:0]   smaller;
    logic [SHIFT_W-1:0] shift;
  } order_t;

  typedef struct packed {
    special_t         special;
    logic             sign;
    logic             subtract;
    logic [EXP_W-1:0] exponent;
    logic [SIG_W-1:0] larger;
    logic [EXT_W-1:0] smaller;
    logic [EXT_W-1:0] limit;
  } align_t;

  typedef struct packed {
    special_t           special;
    logic               sign;
    logic [EXP_W-1:0]   exponent;
    logic [EXT_W:0]     total;
    logic [COUNT_W-1:0] count;
  } total_t;

  if (STAGES != FP_ADD_STAGES) begin : g_depth_check
    $error("fsh_fp32_add has %0d stages, fsh_pkg expects %0d", STAGES, FP_ADD_STAGES);
  end

  // Stage 1: classify and order by magnitude

  fp32_t a_value;
  fp32_t b_value;
  logic a_exp_max;
  logic b_exp_max;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic [EXP_W-1:0] a_exponent;
  logic [EXP_W-1:0] b_exponent;
  logic [EXP_W:0] a_minus_b;
  logic [EXP_W:0] b_minus_a;
  logic swap;
  logic [EXP_W-1:0] distance;
  order_t order_d;
  order_t order_s1;

  assign a_value = a;
  assign b_value = b;

  assign a_exp_max = a_value.exponent == EXP_MAX;
  assign b_exp_max = b_value.exponent == EXP_MAX;
  assign a_nan = a_exp_max && a_value.fraction != '0;
  assign b_nan = b_exp_max && b_value.fraction != '0;
  assign a_inf = a_exp_max && a_value.fraction == '0;
  assign b_inf = b_exp_max && b_value.fraction == '0;

  // treat subnormals as exponent 1 without the hidden bit
  assign a_exponent = (a_value.exponent == '0) ? EXP_W'(1) : a_value.exponent;
  assign b_exponent = (b_value.exponent == '0) ? EXP_W'(1) : b_value.exponent;

  // compare magnitudes and subtract exponents in parallel
  assign swap = b[30:0] > a[30:0];
  assign a_minus_b = {1'b0, a_exponent} - {1'b0, b_exponent};
  assign b_minus_a = {1'b0, b_exponent} - {1'b0, a_exponent};
  assign distance = swap ? b_minus_a[EXP_W-1:0] : a_minus_b[EXP_W-1:0];

  always_comb begin
    order_d.special.nan = a_nan || b_nan || (a_inf && b_inf && (a_value.sign != b_value.sign));
    order_d.special.infinity = a_inf || b_inf;
    order_d.special.infinity_sign = a_inf ? a_value.sign : b_value.sign;
    order_d.sign = swap ? b_value.sign : a_value.sign;
    order_d.subtract = a_value.sign != b_value.sign;
    order_d.exponent = swap ? b_exponent : a_exponent;
    order_d.larger = swap ? {b_value.exponent != '0, b_value.fraction}
                       : {a_value.exponent != '0, a_value.fraction};
    order_d.smaller = swap ? {a_value.exponent != '0, a_value.fraction}
                         : {b_value.exponent != '0, b_value.fraction};
    order_d.shift = (distance > EXP_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : distance[SHIFT_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (en) order_s1 <= order_d;
  end

  // Stage 2: align the smaller operand

  logic [WIDE_W-1:0] smaller_wide;
  logic [EXP_W-1:0] shift_limit;
  align_t align_d;
  align_t align_s2;

  // keep guard and round bits, fold the rest into sticky
  assign smaller_wide = {order_s1.smaller, {SHIFT_MAX{1'b0}}} >> order_s1.shift;

  // Mark the last position the normalizer may shift to, so the leading-zero
  // count stops at exponent 1 and small results come out subnormal.
  assign shift_limit  = order_s1.exponent - EXP_W'(1);

  always_comb begin
    align_d.special = order_s1.special;
    align_d.sign = order_s1.sign;
    align_d.subtract = order_s1.subtract;
    align_d.exponent = order_s1.exponent;
    align_d.larger = order_s1.larger;
    align_d.smaller = {smaller_wide[WIDE_W-1-:SIG_W+2], |smaller_wide[SHIFT_MAX-3:0]};
    align_d.limit = (shift_limit < EXP_W'(EXT_W)) ? (EXT_W'(1) << (EXT_W - 1 - 32'(shift_limit))) : '0;
  end

  always_ff @(posedge clk) begin
    if (en) align_s2 <= align_d;
  end

  // Stage 3: add significands and count leading zeros

  logic [EXT_W:0] larger_ext;
  logic [EXT_W:0] smaller_ext;
  logic cancel;
  logic [EXT_W:0] total;
  logic [COUNT_W-1:0] count;
  total_t total_d;
  total_t total_s3;

  assign larger_ext = {1'b0, align_s2.larger, 3'b000};
  assign smaller_ext = {1'b0, align_s2.smaller};

  // exact cancellation gives +0 under round-to-nearest-even
  assign cancel = align_s2.subtract && larger_ext == smaller_ext;
  assign total = align_s2.subtract ? larger_ext - smaller_ext : larger_ext + smaller_ext;

  // The limit bit stops the count at exponent 1
  fsh_lzc #(
      .WIDTH(EXT_W)
  ) u_count (
      .value(total[EXT_W-1:0] | align_s2.limit),
      .count(count)
  );

  always_comb begin
    total_d.special = align_s2.special;
    total_d.sign = align_s2.sign && !cancel;
    total_d.exponent = align_s2.exponent;
    total_d.total = total;
    total_d.count = count;
  end

  always_ff @(posedge clk) begin
    if (en) total_s3 <= total_d;
  end

  // Stage 4: normalize and round

  logic [EXT_W-1:0] normalized;
  logic [SIG_W-1:0] mantissa;
  logic guard;
  logic sticky;
  logic [EXP_W-1:0] exp_field;
  logic overflow;
  logic round_up;
  logic [30:0] rounded;
  logic [31:0] sum_d;

  assign normalized = total_s3.total[EXT_W-1:0] << total_s3.count;

  always_comb begin
    if (total_s3.total[EXT_W]) begin
      mantissa = total_s3.total[EXT_W-:SIG_W];
      guard = total_s3.total[3];
      sticky = |total_s3.total[2:0];
      exp_field = total_s3.exponent + EXP_W'(1);
      overflow = total_s3.exponent == EXP_MAX - EXP_W'(1);
    end else begin
      mantissa = normalized[EXT_W-1-:SIG_W];
      guard = normalized[2];
      sticky = |normalized[1:0];
      exp_field = normalized[EXT_W-1] ? total_s3.exponent - EXP_W'(total_s3.count) : '0;
      overflow = 1'b0;
    end
  end

  // carry out of the fraction moves into the exponent field
  assign round_up = guard && (sticky || mantissa[0]);
  assign rounded  = {exp_field, mantissa[FRAC_W-1:0]} + 31'(round_up);

  always_comb begin
    if (total_s3.special.nan) begin
      sum_d = FP32_QNAN;
    end else if (total_s3.special.infinity) begin
      sum_d = {total_s3.special.infinity_sign, EXP_MAX, FRAC_W'(0)};
    end else if (overflow) begin
      sum_d = {total_s3.sign, EXP_MAX, FRAC_W'(0)};
    end else begin
      sum_d = {total_s3.sign, rounded};
    end
  end

  always_ff @(posedge clk) begin
    if (en) sum <= sum_d;
  end

endmodule
