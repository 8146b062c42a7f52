// Netlist reset sequence

  // The including testbench connects clk and rst_n to its unit and declares
  // check_controls(), which the sequence calls after every check point.

  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;

  always #1.25 clk = ~clk;

  task automatic check_known(input string name, input logic value);
    if (value !== 1'b0 && value !== 1'b1) begin
      $display("ERROR reset: %s is %b at %0t", name, value, $time);
      errors++;
    end
  endtask

  task automatic run_reset();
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
  endtask

  task automatic finish_reset(input string unit);
    if (errors == 0) $display("PASS gate reset %s", unit);
    else $display("FAIL gate reset %s: %0d unknown control values", unit, errors);
    $finish;
  endtask
