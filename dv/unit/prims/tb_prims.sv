// Common primitives testbench

module tb_prims;

  localparam int ENVS = 20;
  localparam time TIMEOUT = 5ms;

  logic clk = 1'b0;
  logic [ENVS-1:0] done;
  int errors[ENVS];

  always #5 clk = ~clk;

  // SECDED and reset synchronizer
  tb_secded u_secded (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_rst_sync u_rst_sync (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // FIFOs
  tb_fifo #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_fifo_8x1 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_fifo #(
      .WIDTH(8),
      .DEPTH(3)
  ) u_fifo_8x3 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_fifo_1x2 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_fifo #(
      .WIDTH(16),
      .DEPTH(4)
  ) u_fifo_16x4 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_fifo #(
      .WIDTH(72),
      .DEPTH(5)
  ) u_fifo_72x5 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_fifo #(
      .WIDTH(33),
      .DEPTH(16)
  ) u_fifo_33x16 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  // Skid buffers
  tb_skid #(
      .WIDTH(1)
  ) u_skid_1 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_skid #(
      .WIDTH(8)
  ) u_skid_8 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  tb_skid #(
      .WIDTH(72)
  ) u_skid_72 (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
  );

  // Arbiters
  tb_rr_arb #(
      .N(1)
  ) u_arb_1 (
      .clk   (clk),
      .done  (done[11]),
      .errors(errors[11])
  );

  tb_rr_arb #(
      .N(2)
  ) u_arb_2 (
      .clk   (clk),
      .done  (done[12]),
      .errors(errors[12])
  );

  tb_rr_arb #(
      .N(3)
  ) u_arb_3 (
      .clk   (clk),
      .done  (done[13]),
      .errors(errors[13])
  );

  tb_rr_arb #(
      .N(4)
  ) u_arb_4 (
      .clk   (clk),
      .done  (done[14]),
      .errors(errors[14])
  );

  tb_rr_arb #(
      .N(7)
  ) u_arb_7 (
      .clk   (clk),
      .done  (done[15]),
      .errors(errors[15])
  );

  // RAM wrappers
  tb_ram #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_ram_32x16 (
      .clk   (clk),
      .done  (done[16]),
      .errors(errors[16])
  );

  tb_ram #(
      .WIDTH(72),
      .DEPTH(5)
  ) u_ram_72x5 (
      .clk   (clk),
      .done  (done[17]),
      .errors(errors[17])
  );

  tb_ram #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_ram_8x1 (
      .clk   (clk),
      .done  (done[18]),
      .errors(errors[18])
  );

  tb_ram #(
      .WIDTH(256),
      .DEPTH(64)
  ) u_ram_256x64 (
      .clk   (clk),
      .done  (done[19]),
      .errors(errors[19])
  );

  // Collect the verdict
  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $display("FAIL prims: %0d errors", total);
      $fatal(1);
    end
    $display("PASS prims");
    $finish;
  end

  initial begin
    #(TIMEOUT);
    $display("FAIL prims: timed out, done %b", done);
    $fatal(1);
  end

endmodule
