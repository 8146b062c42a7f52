// RAM wrapper tests at the sizes of the shipped builds

module tb_macros;

  // Word width and depth of every wrapper instance in the default, small and
  // mid builds, and one deeper array that spans three macro rows
  typedef struct packed {
    int width;
    int depth;
  } shape_t;

  localparam int SHAPES = 17;
  localparam shape_t SHAPE[SHAPES] = '{
      '{72, 256},
      '{32, 256},
      '{144, 16},
      '{144, 80},
      '{512, 128},
      '{113, 256},
      '{99, 128},
      '{83, 128},
      '{64, 256},
      '{64, 128},
      '{53, 256},
      '{50, 256},
      '{48, 128},
      '{45, 256},
      '{7, 256},
      '{173, 4},
      '{40, 600}
  };
  localparam time TIMEOUT = 5ms;

  logic clk = 1'b0;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];

  always #5 clk = ~clk;

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    tb_ram #(
        .WIDTH(SHAPE[shape].width),
        .DEPTH(SHAPE[shape].depth)
    ) u_ram (
        .clk   (clk),
        .done  (done[shape]),
        .errors(errors[shape])
    );
  end

  // Report the mapping
  initial begin
`ifdef FSH_ASAP7_MACROS
    $display("macros: wrappers over 4096 bits map to ASAP7 macros");
`else
    $display("macros: wrappers hold flop arrays");
`endif
  end

  // Collect the verdict
  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $display("FAIL macros: %0d errors", total);
      $fatal(1);
    end
    $display("PASS macros");
    $finish;
  end

  initial begin
    #(TIMEOUT);
    $display("FAIL macros: timed out, done %b", done);
    $fatal(1);
  end

endmodule
