// Dequantizer

module fsh_deq
  import fsh_pkg::*;
#(
    parameter int LANES = POOL_LANES
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    pool_pipe_en,
    input  logic    rob_deq_valid,
    // last_piece serves the reorder buffer only
    /* verilator lint_off UNUSEDSIGNAL */
    input  rel_t    rob_deq_piece,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    deq_pool_valid,
    output dpiece_t deq_pool_piece
);

  localparam int HALF_LANES = LANES / 2;
  localparam int GRAN_BITS = 128;
  localparam int WINDOW_BITS = POOL_LANES * 16;
  localparam int DEPTH = FP_MUL_STAGES + FP_ADD_STAGES;
  localparam int CODE_W = 8;
  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;

  typedef logic [LANES-1:0][31:0] lanes_t;
  typedef logic [LANES-1:0][CODE_W-1:0] codes_t;

  if (LANES < 2 || LANES > POOL_LANES || LANES % 2 != 0) begin : g_lanes_check
    $error("fsh_deq: LANES %0d must be even and 2 to %0d", LANES, POOL_LANES);
  end

  typedef struct packed {
    pctl_t       ctl;
    logic [31:0] bias;
  } stage_t;

  logic en;

  assign en = pool_pipe_en;

  // Align, extract and widen

  // A reduced build reads only the window bits of its own lanes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WINDOW_BITS-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] lane_mask;
  logic floating;
  logic quantized;
  logic e5m2;
  lanes_t element_d;
  lanes_t operand_d;
  codes_t code_d;

  assign window = rob_deq_piece.data[rob_deq_piece.gran*GRAN_BITS+:WINDOW_BITS];
  assign floating = rob_deq_piece.ctl.fmt inside {FMT_FP32, FMT_FP16, FMT_BF16}
      || fmt_fp8(rob_deq_piece.ctl.fmt);
  assign quantized = fmt_quantized(rob_deq_piece.ctl.fmt);
  assign e5m2 = rob_deq_piece.ctl.fmt == FMT_FP8_E5M2;
  assign lane_mask = LANES'(pool_built_mask(
      LANES,
      pool_lane_mask(
          rob_deq_piece.ctl.meta.dim,
          rob_deq_piece.ctl.chunk,
          rob_deq_piece.ctl.fmt == FMT_FP32,
          rob_deq_piece.ctl.half)
  ));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int POSITION = pool_lane_position(LANES, lane);

    logic [15:0] half_word;
    logic [CODE_W-1:0] quant;
    logic [31:0] from_fp16;
    logic [31:0] from_bf16;
    logic [31:0] from_fp8;

    // INT4 element 2k is the low nibble of byte k, so element l sits at bit 4l
    assign half_word = window[16*POSITION+:16];
    assign quant = (rob_deq_piece.ctl.fmt == FMT_INT4) ? {4'h0, window[4*POSITION+:4]} : window[8*POSITION+:8];

    fsh_fp16_to_fp32 u_fp16 (
        .fp16(half_word),
        .fp32(from_fp16)
    );

    fsh_bf16_to_fp32 u_bf16 (
        .bf16(half_word),
        .fp32(from_bf16)
    );

    // An FP8 element takes the byte an INT8 code would
    fsh_fp8_to_fp32 u_fp8 (
        .e5m2(e5m2),
        .fp8 (window[8*POSITION+:8]),
        .fp32(from_fp8)
    );

    // An FP32 piece fills the lanes of its own half
    always_comb begin
      unique case (rob_deq_piece.ctl.fmt)
        FMT_FP32: element_d[lane] = window[32*(lane%HALF_LANES)+:32];
        FMT_FP16: element_d[lane] = from_fp16;
        FMT_BF16: element_d[lane] = from_bf16;
        FMT_FP8_E4M3, FMT_FP8_E5M2: element_d[lane] = from_fp8;
        default: element_d[lane] = '0;
      endcase
      if (!lane_mask[lane]) element_d[lane] = '0;
    end

    // A float lane multiplies its element by 1 and a quantized lane the scale
    // by its code. A lane outside the piece takes code 0, which gives the same
    // signed zero or NaN as a zero element times the scale. An unused format
    // code passes its byte times 1.0.
    always_comb begin
      if (floating) begin
        operand_d[lane] = element_d[lane];
        code_d[lane] = CODE_W'(1);
      end else begin
        operand_d[lane] = quantized ? rob_deq_piece.scale : FP32_ONE;
        code_d[lane] = lane_mask[lane] ? quant : '0;
      end
    end
  end

  logic valid_s1;
  pctl_t ctl_s1;
  logic [31:0] bias_s1;
  lanes_t operand_s1;
  codes_t code_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (en) begin
      valid_s1 <= rob_deq_valid;
    end
  end

  // Float formats pass through as x * 1 + (-0.0), which is exact and
  // gives every format the same depth.
  always_ff @(posedge clk) begin
    if (en) begin
      ctl_s1 <= rob_deq_piece.ctl;
      bias_s1 <= quantized ? rob_deq_piece.bias : FP32_NEG_ZERO;
      operand_s1 <= operand_d;
      code_s1 <= code_d;
    end
  end

  // Apply scale and bias

  lanes_t product;
  lanes_t value;
  logic [DEPTH-1:0] valid_q;
  stage_t stage_q[DEPTH];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_arith
    fsh_fp32_u8_mul u_scale (
        .clk    (clk),
        .en     (en),
        .a      (operand_s1[lane]),
        .code   (code_s1[lane]),
        .product(product[lane])
    );

    fsh_fp32_add u_bias (
        .clk(clk),
        .en (en),
        .a  (product[lane]),
        .b  (stage_q[FP_MUL_STAGES-1].bias),
        .sum(value[lane])
    );
  end

  // Carry the piece alongside

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[DEPTH-2:0], valid_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      stage_q[0] <= '{ctl: ctl_s1, bias: bias_s1};
      for (int i = 1; i < DEPTH; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  // Write the lanes a reduced build leaves out as zero
  always_comb begin
    deq_pool_piece = '{ctl: stage_q[DEPTH-1].ctl, data: '0};
    for (int lane = 0; lane < LANES; lane++) begin
      deq_pool_piece.data[32*pool_lane_position(LANES, lane)+:32] = value[lane];
    end
  end

  assign deq_pool_valid = valid_q[DEPTH-1];

endmodule
