// RAM wrapper tests at the sizes of the shipped builds

module tb_macros;

  // Word width, depth and read select of every wrapper instance in the
  // default, small and mid builds, then arrays that reach the other tilings
  // of the single-port wrapper
  typedef struct packed {
    int width;
    int depth;
    bit direct;
  } shape_t;

  localparam int SHAPES = 32;
  localparam shape_t SHAPE[SHAPES] = '{
      '{32, 256, 0},
      '{62, 256, 0},
      '{72, 256, 0},
      '{576, 256, 1},
      '{62, 128, 0},
      '{72, 128, 0},
      '{144, 16, 0},
      '{576, 128, 1},
      '{62, 64, 0},
      '{72, 64, 0},
      '{144, 80, 0},
      '{576, 64, 1},
      '{7, 512, 0},
      '{45, 256, 0},
      '{48, 128, 0},
      '{50, 256, 0},
      '{55, 512, 0},
      '{64, 128, 0},
      '{64, 512, 0},
      '{83, 128, 0},
      '{99, 128, 0},
      '{113, 256, 0},
      '{177, 4, 0},
      '{216, 32, 0},
      '{512, 128, 0},
      '{40, 600, 0},
      '{768, 300, 1},
      '{288, 600, 0},
      '{480, 256, 0},
      '{512, 64, 0},
      '{480, 40, 1},
      '{144, 48, 0}
  };
  localparam time TIMEOUT = 5ms;

  logic clk = 1'b0;
  logic [SHAPES-1:0] done;
  int errors[SHAPES];

  always #5 clk = ~clk;

  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    tb_ram #(
        .WIDTH        (SHAPE[shape].width),
        .DEPTH        (SHAPE[shape].depth),
        .DIRECT_SELECT(SHAPE[shape].direct)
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
