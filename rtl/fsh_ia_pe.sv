// Interaction processing element

module fsh_ia_pe
  import fsh_pkg::*;
(
    input logic clk,

    // Operands from the left and from above
    input  logic [15:0] left_pe_row,
    input  logic        left_pe_load,
    input  logic [15:0] top_pe_col,
    output logic [15:0] pe_right_row,
    output logic        pe_right_load,
    output logic [15:0] pe_bottom_col,

    // Partial sums, one per cycle in k mod 4 order
    output logic [31:0] pe_comb_sum
);

  localparam logic [31:0] FP32_NEG_ZERO = 32'h8000_0000;

  logic [15:0] pe_row_q;
  logic [15:0] pe_col_q;
  logic pe_load_q;
  logic [31:0] product;
  logic [31:0] addend;

  // Register operands and pass them on
  always_ff @(posedge clk) begin
    pe_row_q  <= left_pe_row;
    pe_col_q  <= top_pe_col;
    pe_load_q <= left_pe_load;
  end

  assign pe_right_row  = pe_row_q;
  assign pe_right_load = pe_load_q;
  assign pe_bottom_col = pe_col_q;

  fsh_bf16_mul u_mul (
      .clk    (clk),
      .en     (1'b1),
      .a      (pe_row_q),
      .b      (pe_col_q),
      .product(product)
  );

  // A tile's first four products start the partial sums. Adding them to
  // negative zero returns every product unchanged, -0 and NaN included, so
  // the adder loop needs no bypass and the previous tile drains meanwhile.
  assign addend = pe_load_q ? FP32_NEG_ZERO : pe_comb_sum;

  fsh_fp32_add u_add (
      .clk(clk),
      .en (1'b1),
      .a  (addend),
      .b  (product),
      .sum(pe_comb_sum)
  );

endmodule
