// Leading-zero counter

module fsh_lzc #(
    parameter  int WIDTH   = 24,
    localparam int COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value,
    output logic [COUNT_W-1:0] count
);

  localparam int PAD_W = 1 << COUNT_W;

  logic [PAD_W-1:0] bits;

  // Pad with ones so an all-zero value counts WIDTH
  always_comb begin
    bits = {value, {(PAD_W - WIDTH) {1'b1}}};
    for (int level = COUNT_W - 1; level >= 0; level--) begin
      count[level] = (bits >> (PAD_W - (1 << level))) == '0;
      if (count[level]) bits = bits << (1 << level);
    end
  end

endmodule
