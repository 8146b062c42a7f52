// Single-port RAM wrapper

module fsh_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    // Only the macro branch reads it
    /* verilator lint_off UNUSEDPARAM */
    parameter bit DIRECT_SELECT = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         en,
    input  logic                                         we,
    input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  logic [                            WIDTH-1:0] wdata,
    output logic [                            WIDTH-1:0] rdata
);

`ifdef FSH_ASAP7_MACROS
  // Keep arrays up to 4096 bits in flops
  localparam int FLOP_BITS_MAX = 4096;
  localparam bit MACRO_MAPPED = (WIDTH * DEPTH) > FLOP_BITS_MAX;
`else
  localparam bit MACRO_MAPPED = 1'b0;
`endif

  if (!MACRO_MAPPED) begin : g_model
    logic [WIDTH-1:0] ram_mem_q[DEPTH];
    logic [WIDTH-1:0] ram_rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        ram_mem_q[addr] <= wdata;
      end
      if (en && !we) begin
        ram_rdata_q <= ram_mem_q[addr];
      end
    end

    assign rdata = ram_rdata_q;
  end : g_model

`ifdef FSH_ASAP7_MACROS
  if (MACRO_MAPPED) begin : g_macro
    // Tile 256-bit macros across the width and fakeram7_256x32 columns over the rest
    localparam int NARROW_WIDTH = 32;
    localparam int WIDE_WIDTH = 256;
    localparam int MACRO_DEPTH = 256;
    localparam int MACRO_ADDR_W = 8;
    localparam bit SHALLOW = DEPTH <= 64;
    localparam int SHALLOW_ADDR_W = 6;
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    // A shallow array takes one more fakeram7_64x256 in place of more than
    // four fakeram7_256x32 columns, because the libraries give that macro
    // less area than five of them.
    localparam int WIDE_LEFT = WIDTH % WIDE_WIDTH;
    localparam bit WIDE_ROUND_UP = SHALLOW && WIDE_LEFT > 4 * NARROW_WIDTH;
    localparam int WIDE_COLS = WIDTH / WIDE_WIDTH + (WIDE_ROUND_UP ? 1 : 0);
    localparam int NARROW_BITS = WIDE_ROUND_UP ? 0 : WIDE_LEFT;
    localparam int NARROW_COLS = (NARROW_BITS + NARROW_WIDTH - 1) / NARROW_WIDTH;
    localparam int NARROW_LSB = WIDE_COLS * WIDE_WIDTH;
    localparam int TILE_WIDTH = NARROW_LSB + NARROW_COLS * NARROW_WIDTH;

    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_ADDR_W = ADDR_W + MACRO_ADDR_W;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] tile_row;
    logic [MACRO_ADDR_W-1:0] tile_word;
    logic [TILE_WIDTH-1:0] tile_wdata;
    logic [ROWS-1:0] row_ce;
    logic [ROWS-1:0] row_ce_s0n;
    logic we_s0n;
    logic [MACRO_ADDR_W-1:0] tile_word_s0n;
    logic [TILE_WIDTH-1:0] tile_wdata_s0n;
    logic [ROWS-1:0] row_ce_pin;
    logic [MACRO_ADDR_W-1:0] tile_word_pin;
    logic [TILE_WIDTH-1:0] tile_rdata[ROWS];
    logic rd_valid_s1;
    logic [WIDTH-1:0] rd_data_s1;
    logic [WIDTH-1:0] rd_hold_q;

    // Split the address into macro row and word
    assign tile_addr  = TILE_ADDR_W'(addr);
    assign tile_row   = ROW_W'(tile_addr[TILE_ADDR_W-1:MACRO_ADDR_W]);
    assign tile_word  = tile_addr[MACRO_ADDR_W-1:0];
    assign tile_wdata = TILE_WIDTH'(wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row_ce
      assign row_ce[row] = en && (tile_row == ROW_W'(row));
    end : g_row_ce

    // Drive the macro pins from falling-edge copies of the request. The
    // macro still reads and writes at the same rising edge, but its pins
    // gain half a period of hold, because the clock tree reaches the macro
    // clock pins up to 120 ps later than the flops that feed them at the
    // fast corner. A reset asserted in the request cycle drops the request.
    // The address and write select load in every cycle, because the macro
    // ignores them without its enable and the enable is the late input.
    always_ff @(negedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_ce_s0n <= '0;
        we_s0n     <= 1'b0;
      end else begin
        row_ce_s0n <= row_ce;
        we_s0n     <= we;
      end
    end

    always_ff @(negedge clk) begin
      tile_word_s0n <= tile_word;
      if (en && we) begin
        tile_wdata_s0n <= tile_wdata;
      end
    end

    // Take the enables and address straight to the pins with DIRECT_SELECT.
    // A user whose read request settles too late for half a period sets it,
    // and its macro pins then need hold buffers in layout.
    assign row_ce_pin    = DIRECT_SELECT ? row_ce : row_ce_s0n;
    assign tile_word_pin = DIRECT_SELECT ? tile_word : tile_word_s0n;

    // Place the wide columns first and the narrow ones above them
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < WIDE_COLS; col++) begin : g_wide_col
        if (SHALLOW) begin : g_shallow
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce_pin[row]),
              .we_in  (we_s0n),
              .addr_in(tile_word_pin[SHALLOW_ADDR_W-1:0]),
              .wd_in  (tile_wdata_s0n[col*WIDE_WIDTH+:WIDE_WIDTH]),
              .rd_out (tile_rdata[row][col*WIDE_WIDTH+:WIDE_WIDTH])
          );
        end else begin : g_deep
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce_pin[row]),
              .we_in  (we_s0n),
              .addr_in(tile_word_pin),
              .wd_in  (tile_wdata_s0n[col*WIDE_WIDTH+:WIDE_WIDTH]),
              .rd_out (tile_rdata[row][col*WIDE_WIDTH+:WIDE_WIDTH])
          );
        end
      end : g_wide_col

      for (genvar col = 0; col < NARROW_COLS; col++) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (row_ce_pin[row]),
            .we_in  (we_s0n),
            .addr_in(tile_word_pin),
            .wd_in  (tile_wdata_s0n[NARROW_LSB+col*NARROW_WIDTH+:NARROW_WIDTH]),
            .rd_out (tile_rdata[row][NARROW_LSB+col*NARROW_WIDTH+:NARROW_WIDTH])
        );
      end : g_col
    end : g_row

    // Track the read in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_s1 <= 1'b0;
      end else begin
        rd_valid_s1 <= en && !we;
      end
    end

    // Select the row read
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] rd_row_s1;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          rd_row_s1 <= tile_row;
        end
      end

      assign rd_data_s1 = tile_rdata[rd_row_s1][WIDTH-1:0];
    end else begin : g_row_one
      assign rd_data_s1 = tile_rdata[0][WIDTH-1:0];
    end

    // Hold the read data until the next read. The macro output is defined
    // only in the cycle after a read, so it is captured before it changes.
    always_ff @(posedge clk) begin
      if (rd_valid_s1) begin
        rd_hold_q <= rd_data_s1;
      end
    end

    assign rdata = rd_valid_s1 ? rd_data_s1 : rd_hold_q;
  end : g_macro
`endif

endmodule
