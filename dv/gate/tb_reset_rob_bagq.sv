// Bag queue netlist reset

`timescale 1ns / 1ps

module tb_reset_rob_bagq;
  import fsh_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;

  // Control inputs idle, data inputs unknown
  logic push_valid = 1'b0;
  bag_t push_bag = 'x;
  logic pop_ready = 1'b0;

  wire push_ready;
  wire pop_valid;
  wire [$bits(bag_t)-1:0] pop_bag;

  fsh_rob_bagq dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_bag  (push_bag),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_bag   (pop_bag)
  );

  always #1.25 clk = ~clk;

  task automatic check_known(input string name, input logic value);
    if (value !== 1'b0 && value !== 1'b1) begin
      $display("ERROR reset: %s is %b at %0t", name, value, $time);
      errors++;
    end
  endtask

  // Check every valid and ready output
  task automatic check_controls();
    check_known("push_ready", push_ready);
    check_known("pop_valid", pop_valid);
  endtask

  initial begin
    // Hold reset from time zero
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    $display("reset: %0d cycles in reset, checking controls", RESET_CYCLES);
    check_controls();

    // Release away from the clock edge
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset: released, checking controls for %0d cycles", CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_controls();
    end

    // Expect an empty queue that accepts
    if (push_ready !== 1'b1 || pop_valid !== 1'b0) begin
      $display("ERROR reset: empty queue shows push_ready %b pop_valid %b", push_ready, pop_valid);
      errors++;
    end

    if (errors == 0) $display("PASS gate reset fsh_rob_bagq");
    else $display("FAIL gate reset fsh_rob_bagq: %0d unknown control values", errors);
    $finish;
  end

endmodule
