// Gradient coefficient word

module fsh_grad_coef
  import fsh_pkg::*;
  import fsh_grad_pkg::*;
(
    input logic clk,

    // Word op in the cycle after its issue, with the dY buffer row
    input logic                dy_bf16,
    input logic                op_valid,
    input logic                op_odd_word,
    input logic         [31:0] op_scalar,
    input grad_dy_row_t        dy_row,

    // Coefficient word, FP_MUL_STAGES + 1 cycles later
    output logic [GRAD_WORD_BITS-1:0] coef
);

  localparam int FP32_BEAT_LANES = AXI_DATA_W / 32;
  localparam int BF16_BEAT_LANES = AXI_DATA_W / 16;

  typedef logic [GRAD_LANES-1:0][31:0] lanes_t;

  // Widen the dY lanes of the word

  lanes_t fp32_lanes;
  lanes_t bf16_lanes;
  lanes_t dy_lanes_q;
  logic [31:0] scalar_q;

  // An FP32 word fills the four banks of its row, a BF16 word two of them
  always_comb begin
    for (int lane = 0; lane < GRAD_LANES; lane++) begin
      fp32_lanes[lane] = dy_row[lane/FP32_BEAT_LANES][32*(lane%FP32_BEAT_LANES)+:32];
    end
  end

  for (genvar lane = 0; lane < GRAD_LANES; lane++) begin : g_widen
    logic [15:0] bf16_value;

    assign bf16_value = dy_row[{
      op_odd_word, 1'(lane/BF16_BEAT_LANES)
    }][16*(lane%BF16_BEAT_LANES)+:16];

    fsh_bf16_to_fp32 u_widen (
        .bf16(bf16_value),
        .fp32(bf16_lanes[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      dy_lanes_q <= dy_bf16 ? bf16_lanes : fp32_lanes;
      scalar_q   <= op_scalar;
    end
  end

  // Multiply every lane by the scalar, which also makes every NaN canonical
  for (genvar lane = 0; lane < GRAD_LANES; lane++) begin : g_mul
    fsh_fp32_mul u_mul (
        .clk    (clk),
        .en     (1'b1),
        .a      (dy_lanes_q[lane]),
        .b      (scalar_q),
        .product(coef[32*lane+:32])
    );
  end

endmodule
