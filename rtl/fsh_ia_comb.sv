// Interaction column combiner

module fsh_ia_comb
  import fsh_pkg::*;
#(
    parameter int ARRAY_N = DEFAULT_ARRAY_N,
    parameter int COLUMN  = 0
) (
    input logic clk,
    input logic rst_n,

    // Drain token, one cycle before row 0 leaves s0
    input logic                  array_comb_drain,
    input logic [ARRAY_N*32-1:0] pe_comb_sum,

    // Result of tile row i, aligned across columns
    output logic [31:0] comb_out_result
);

  localparam int PARTIALS = 4;
  localparam int WINDOW = ARRAY_N + PARTIALS - 1;
  localparam int DESKEW = ia_deskew_stages(ARRAY_N) - COLUMN;

  if (FP_ADD_STAGES != PARTIALS) begin : g_loop_check
    $error("fsh_ia_comb: the adder loop must hold exactly %0d partial sums", PARTIALS);
  end

  // Track which row drains which partial sum
  logic [WINDOW-1:0] comb_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_drain_q <= '0;
    end else begin
      comb_drain_q <= {comb_drain_q[WINDOW-2:0], array_comb_drain};
    end
  end

  // Gather partial sum r of row i while the token is i + r cycles old.
  // Tiles are at least ARRAY_N cycles apart, so every bus has one source.
  logic [PARTIALS-1:0][31:0] bus_d;
  logic [PARTIALS-1:0][31:0] comb_bus_q;

  always_comb begin
    for (int part = 0; part < PARTIALS; part++) begin
      bus_d[part] = '0;
      for (int row = 0; row < ARRAY_N; row++) begin
        bus_d[part] |= pe_comb_sum[row*32+:32] & {32{comb_drain_q[row+part]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    comb_bus_q <= bus_d;
  end

  // Pair s0 with s1 and s2 with s3
  logic [31:0] comb_s0_q;
  logic [31:0] comb_s2_q;
  logic [31:0] low_sum;
  logic [31:0] high_sum;
  logic [31:0] comb_low_q[2];
  logic [31:0] result;

  always_ff @(posedge clk) begin
    comb_s0_q <= comb_bus_q[0];
    comb_s2_q <= comb_bus_q[2];
  end

  fsh_fp32_add u_add_low (
      .clk(clk),
      .en (1'b1),
      .a  (comb_s0_q),
      .b  (comb_bus_q[1]),
      .sum(low_sum)
  );

  fsh_fp32_add u_add_high (
      .clk(clk),
      .en (1'b1),
      .a  (comb_s2_q),
      .b  (comb_bus_q[3]),
      .sum(high_sum)
  );

  // Wait for the high pair, two cycles behind
  always_ff @(posedge clk) begin
    comb_low_q[0] <= low_sum;
    comb_low_q[1] <= comb_low_q[0];
  end

  fsh_fp32_add u_add_total (
      .clk(clk),
      .en (1'b1),
      .a  (comb_low_q[1]),
      .b  (high_sum),
      .sum(result)
  );

  // Deskew so every column of a row leaves together
  if (DESKEW == 0) begin : g_no_deskew
    assign comb_out_result = result;
  end else begin : g_deskew
    logic [31:0] comb_deskew_q[DESKEW];

    always_ff @(posedge clk) begin
      comb_deskew_q[0] <= result;
      for (int stage = 1; stage < DESKEW; stage++) begin
        comb_deskew_q[stage] <= comb_deskew_q[stage-1];
      end
    end

    assign comb_out_result = comb_deskew_q[DESKEW-1];
  end

endmodule
