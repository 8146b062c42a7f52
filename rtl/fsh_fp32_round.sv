// FP32 product normalize and round

module fsh_fp32_round
  import fsh_pkg::*;
#(
    parameter int PROD_W = 48,
    parameter bit ROUND_STAGE = 1'b0,
    localparam int EXP_W = 8,
    localparam int FRAC_W = 23,
    localparam int SIG_W = FRAC_W + 1,
    localparam int RSHIFT_MAX = SIG_W + 1,
    localparam int FRAME_W = PROD_W + RSHIFT_MAX,
    localparam int SHIFT_W = $clog2(FRAME_W + 1),
    localparam int SCALE_W = EXP_W + 2
) (
    // Clock and enable serve only a separate round stage
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                      clk,
    input  logic                      en,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      nan,
    input  logic                      infinity,
    input  logic                      zero,
    input  logic                      sign,
    input  logic        [ PROD_W-1:0] product,
    input  logic signed [SCALE_W-1:0] exponent,
    input  logic        [SHIFT_W-1:0] shift,
    input  logic                      extra_allowed,
    output logic        [       31:0] result
);

  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic signed [SCALE_W-1:0] SCALE_MAX = SCALE_W'(EXP_MAX);

  typedef struct packed {
    logic              nan;
    logic              infinity;
    logic              zero;
    logic              sign;
    logic              overflow;
    logic [EXP_W-1:0]  exponent;
    logic [FRAC_W-1:0] fraction;
    logic              guard;
    logic              sticky;
  } normal_t;

  // Normalize

  logic [FRAME_W-1:0] coarse_frame;
  logic extra;
  logic [FRAME_W-1:0] frame;
  logic signed [SCALE_W-1:0] frame_exponent;
  normal_t normal_d;
  normal_t normal;

  assign coarse_frame = {{RSHIFT_MAX{1'b0}}, product} << shift;
  assign extra = !coarse_frame[FRAME_W-1] && extra_allowed;
  assign frame = extra ? coarse_frame << 1 : coarse_frame;
  assign frame_exponent = exponent - SCALE_W'(extra);

  // The hidden bit is not kept because the exponent field implies it
  always_comb begin
    normal_d.nan = nan;
    normal_d.infinity = infinity;
    normal_d.zero = zero;
    normal_d.sign = sign;
    normal_d.overflow = frame[FRAME_W-1] && frame_exponent >= SCALE_MAX;
    normal_d.exponent = frame[FRAME_W-1] ? frame_exponent[EXP_W-1:0] : '0;
    normal_d.fraction = frame[FRAME_W-2-:FRAC_W];
    normal_d.guard = frame[PROD_W];
    normal_d.sticky = |frame[PROD_W-1:0];
  end

  // Register the normalized value when rounding has its own stage
  if (ROUND_STAGE) begin : g_round_stage
    normal_t normal_s2;

    always_ff @(posedge clk) begin
      if (en) normal_s2 <= normal_d;
    end

    assign normal = normal_s2;
  end else begin : g_round_direct
    assign normal = normal_d;
  end

  // Round to nearest even

  logic round_up;
  logic [30:0] rounded;

  // carry out of the fraction moves into the exponent field
  assign round_up = normal.guard && (normal.sticky || normal.fraction[0]);
  assign rounded  = {normal.exponent, normal.fraction} + 31'(round_up);

  always_comb begin
    if (normal.nan) begin
      result = FP32_QNAN;
    end else if (normal.infinity || normal.overflow) begin
      result = {normal.sign, EXP_MAX, FRAC_W'(0)};
    end else if (normal.zero) begin
      result = {normal.sign, 31'(0)};
    end else begin
      result = {normal.sign, rounded};
    end
  end

endmodule
