// Scratchpad testbench

module tb_spad;

  localparam int BUILDS = 4;
  localparam int RESET_CYCLES = 4;

  logic clk = 1'b0;
  logic rst_n;
  logic [BUILDS-1:0] finished;
  int errors[BUILDS];

  always #5 clk = ~clk;

  // Four builds side by side, one per array size and the layout build
  tb_spad_env #(
      .ARRAY_N(16),
      .D_MAX  (256),
      .F_MAX  (64),
      .SAMPLES(48),
      .NAME   ("n16")
  ) u_n16 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[0]),
      .errors  (errors[0])
  );

  tb_spad_env #(
      .ARRAY_N(8),
      .D_MAX  (192),
      .F_MAX  (20),
      .SAMPLES(120),
      .NAME   ("n8")
  ) u_n8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[1]),
      .errors  (errors[1])
  );

  tb_spad_env #(
      .ARRAY_N(2),
      .D_MAX  (80),
      .F_MAX  (18),
      .SAMPLES(120),
      .NAME   ("n2")
  ) u_n2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[2]),
      .errors  (errors[2])
  );

  tb_spad_env #(
      .ARRAY_N(2),
      .D_MAX  (256),
      .F_MAX  (64),
      .LANES  (32),
      .SAMPLES(16),
      .NAME   ("n2_lanes32")
  ) u_n2_lanes32 (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[3]),
      .errors  (errors[3])
  );

  // Apply the asynchronous reset at time 0
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  end

  initial begin
    int total;
    wait (finished == '1);
    total = 0;
    for (int b = 0; b < BUILDS; b++) total += errors[b];
    if (total == 0) begin
      $display("PASS spad");
    end else begin
      $display("FAIL spad: %0d errors", total);
    end
    $finish;
  end

endmodule
