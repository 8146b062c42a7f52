// SECDED encoder

module fsh_secded_enc
  import fsh_secded_pkg::*;
(
    input  logic [ SECDED_DATA_W-1:0] data,
    output logic [SECDED_CHECK_W-1:0] check
);

  // Compute row parities
  always_comb begin
    for (int row = 0; row < SECDED_CHECK_W; row++) begin
      check[row] = ^(data & SECDED_H_ROW[row]);
    end
  end

endmodule
