// Reset synchronizer test

module tb_rst_sync (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic rst_n_in;
  logic rst_n_out;

  fsh_rst_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  initial begin
    int offset;
    done = 1'b0;
    errors = 0;

    // Output low from time zero
    rst_n_in = 1'b1;
    #1 rst_n_in = 1'b0;
    #1;
    if (rst_n_out !== 1'b0) begin
      $display("ERROR rst_sync: output high while input low at start");
      errors++;
    end

    for (int trial = 0; trial < 50; trial++) begin
      // Release between edges
      @(posedge clk);
      offset = $urandom_range(1, 8);
      repeat (offset) #1;
      rst_n_in = 1'b1;

      // Low through the first edge, high after the second
      @(posedge clk);
      #1;
      if (rst_n_out !== 1'b0) begin
        $display("ERROR rst_sync: trial %0d released after one edge", trial);
        errors++;
      end
      @(posedge clk);
      #1;
      if (rst_n_out !== 1'b1) begin
        $display("ERROR rst_sync: trial %0d not released after two edges", trial);
        errors++;
      end

      // Assert between edges without a clock
      repeat ($urandom_range(0, 3)) @(posedge clk);
      offset = $urandom_range(1, 8);
      repeat (offset) #1;
      rst_n_in = 1'b0;
      #0.5;
      if (rst_n_out !== 1'b0) begin
        $display("ERROR rst_sync: trial %0d assert waited for a clock", trial);
        errors++;
      end
    end
    $display("rst_sync: 50 trials, %0d errors", errors);
    done = 1'b1;
  end

endmodule
