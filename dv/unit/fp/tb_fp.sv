// Floating-point primitives against NumPy vectors

module tb_fp;
  import fsh_pkg::*;

  localparam int STREAMS = 7;

  logic clk;
  logic [STREAMS-1:0] done;
  int vectors[STREAMS];
  int misses[STREAMS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // FP32 adder
  logic add_en;
  logic [31:0] add_a;
  logic [31:0] add_b;
  logic [31:0] add_sum;

  fsh_fp32_add u_fp32_add (
      .clk(clk),
      .en (add_en),
      .a  (add_a),
      .b  (add_b),
      .sum(add_sum)
  );

  tb_fp_stream #(
      .NAME  ("fsh_fp32_add"),
      .STAGES(FP_ADD_STAGES)
  ) u_fp32_add_stream (
      .clk    (clk),
      .en     (add_en),
      .a      (add_a),
      .b      (add_b),
      .result (add_sum),
      .done   (done[0]),
      .vectors(vectors[0]),
      .misses (misses[0])
  );

  // FP32 multiplier
  logic mul_en;
  logic [31:0] mul_a;
  logic [31:0] mul_b;
  logic [31:0] mul_product;

  fsh_fp32_mul u_fp32_mul (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a),
      .b      (mul_b),
      .product(mul_product)
  );

  tb_fp_stream #(
      .NAME  ("fsh_fp32_mul"),
      .STAGES(FP_MUL_STAGES)
  ) u_fp32_mul_stream (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a),
      .b      (mul_b),
      .result (mul_product),
      .done   (done[1]),
      .vectors(vectors[1]),
      .misses (misses[1])
  );

  // BF16 multiplier
  logic bf16_mul_en;
  logic [15:0] bf16_mul_a;
  logic [15:0] bf16_mul_b;
  logic [31:0] bf16_mul_product;

  fsh_bf16_mul u_bf16_mul (
      .clk    (clk),
      .en     (bf16_mul_en),
      .a      (bf16_mul_a),
      .b      (bf16_mul_b),
      .product(bf16_mul_product)
  );

  tb_fp_stream #(
      .NAME  ("fsh_bf16_mul"),
      .STAGES(BF16_MUL_STAGES),
      .A_W   (16),
      .B_W   (16)
  ) u_bf16_mul_stream (
      .clk    (clk),
      .en     (bf16_mul_en),
      .a      (bf16_mul_a),
      .b      (bf16_mul_b),
      .result (bf16_mul_product),
      .done   (done[2]),
      .vectors(vectors[2]),
      .misses (misses[2])
  );

  // FP16 to FP32
  logic [15:0] fp16_in;
  logic [15:0] fp16_unused;
  logic [31:0] fp16_out;

  fsh_fp16_to_fp32 u_fp16_to_fp32 (
      .fp16(fp16_in),
      .fp32(fp16_out)
  );

  tb_fp_stream #(
      .NAME      ("fsh_fp16_to_fp32"),
      .A_W       (16),
      .B_W       (16),
      .TWO_INPUTS(1'b0)
  ) u_fp16_to_fp32_stream (
      .clk    (clk),
      .en     (),
      .a      (fp16_in),
      .b      (fp16_unused),
      .result (fp16_out),
      .done   (done[3]),
      .vectors(vectors[3]),
      .misses (misses[3])
  );

  // BF16 to FP32
  logic [15:0] widen_in;
  logic [15:0] widen_unused;
  logic [31:0] widen_out;

  fsh_bf16_to_fp32 u_bf16_to_fp32 (
      .bf16(widen_in),
      .fp32(widen_out)
  );

  tb_fp_stream #(
      .NAME      ("fsh_bf16_to_fp32"),
      .A_W       (16),
      .B_W       (16),
      .TWO_INPUTS(1'b0)
  ) u_bf16_to_fp32_stream (
      .clk    (clk),
      .en     (),
      .a      (widen_in),
      .b      (widen_unused),
      .result (widen_out),
      .done   (done[4]),
      .vectors(vectors[4]),
      .misses (misses[4])
  );

  // FP32 to BF16
  logic [31:0] narrow_in;
  logic [31:0] narrow_unused;
  logic [15:0] narrow_out;

  fsh_fp32_to_bf16 u_fp32_to_bf16 (
      .fp32(narrow_in),
      .bf16(narrow_out)
  );

  tb_fp_stream #(
      .NAME      ("fsh_fp32_to_bf16"),
      .R_W       (16),
      .TWO_INPUTS(1'b0)
  ) u_fp32_to_bf16_stream (
      .clk    (clk),
      .en     (),
      .a      (narrow_in),
      .b      (narrow_unused),
      .result (narrow_out),
      .done   (done[5]),
      .vectors(vectors[5]),
      .misses (misses[5])
  );

  // FP32 by unsigned byte multiplier
  logic code_mul_en;
  logic [31:0] code_mul_a;
  logic [7:0] code_mul_code;
  logic [31:0] code_mul_product;

  fsh_fp32_u8_mul u_fp32_u8_mul (
      .clk    (clk),
      .en     (code_mul_en),
      .a      (code_mul_a),
      .code   (code_mul_code),
      .product(code_mul_product)
  );

  tb_fp_stream #(
      .NAME  ("fsh_fp32_u8_mul"),
      .STAGES(FP_MUL_STAGES),
      .B_W   (8)
  ) u_fp32_u8_mul_stream (
      .clk    (clk),
      .en     (code_mul_en),
      .a      (code_mul_a),
      .b      (code_mul_code),
      .result (code_mul_product),
      .done   (done[6]),
      .vectors(vectors[6]),
      .misses (misses[6])
  );

  // report once every stream has finished
  initial begin
    int total_vectors;
    int total_misses;
    wait (&done);
    total_vectors = 0;
    total_misses  = 0;
    foreach (misses[i]) begin
      total_vectors += vectors[i];
      total_misses += misses[i];
    end
    if (total_misses == 0) begin
      $display("tb_fp: PASS, %0d vectors in %0d modules", total_vectors, STREAMS);
      $finish;
    end else begin
      $fatal(1, "tb_fp: FAIL, %0d misses in %0d vectors", total_misses, total_vectors);
    end
  end

endmodule
