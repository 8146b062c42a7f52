// SECDED decoder

module fsh_secded_dec
  import fsh_secded_pkg::*;
(
    input  logic [ SECDED_DATA_W-1:0] data_in,
    input  logic [SECDED_CHECK_W-1:0] check_in,
    output logic [ SECDED_DATA_W-1:0] data_out,
    output logic                      err_single,
    output logic                      err_double
);

  logic [SECDED_CHECK_W-1:0] check_expected;
  logic [SECDED_CHECK_W-1:0] syndrome;
  logic [ SECDED_DATA_W-1:0] data_flip;
  logic                      syndrome_check_bit;

  fsh_secded_enc u_enc (
      .data (data_in),
      .check(check_expected)
  );

  assign syndrome = check_expected ^ check_in;

  // Locate a single data bit error
  always_comb begin
    for (int bit_index = 0; bit_index < SECDED_DATA_W; bit_index++) begin
      data_flip[bit_index] = (syndrome == SECDED_H_COLUMN[bit_index]);
    end
  end

  // Detect a single check bit error
  always_comb begin
    syndrome_check_bit = 1'b0;
    for (int row = 0; row < SECDED_CHECK_W; row++) begin
      syndrome_check_bit |= (syndrome == (SECDED_CHECK_W'(1) << row));
    end
  end

  assign data_out   = data_in ^ data_flip;
  assign err_single = (|data_flip) | syndrome_check_bit;
  assign err_double = (|syndrome) & ~err_single;

endmodule
