// Bag queue netlist reset

`timescale 1ns / 1ps

module tb_reset_rob_bagq;
  import fsh_pkg::*;

  `include "tb_reset_seq.svh"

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

  // Check every valid and ready output
  task automatic check_controls();
    check_known("push_ready", push_ready);
    check_known("pop_valid", pop_valid);
  endtask

  initial begin
    run_reset();

    // Expect an empty queue that accepts
    if (push_ready !== 1'b1 || pop_valid !== 1'b0) begin
      $display("ERROR reset: empty queue shows push_ready %b pop_valid %b", push_ready, pop_valid);
      errors++;
    end

    finish_reset("fsh_rob_bagq");
  end

endmodule
