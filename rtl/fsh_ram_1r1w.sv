// One-read one-write RAM wrapper

module fsh_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         wr_en,
    input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input  logic [                            WIDTH-1:0] wr_data,
    input  logic                                         rd_en,
    input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output logic [                            WIDTH-1:0] rd_data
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
    logic [WIDTH-1:0] ram_rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        ram_mem_q[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        ram_rd_data_q <= ram_mem_q[rd_addr];
      end
    end

    assign rd_data = ram_rd_data_q;
  end : g_model

`ifdef FSH_ASAP7_MACROS
  if (MACRO_MAPPED) begin : g_macro
    // Tile fakeregfile_128x64 by width and depth
    localparam int MACRO_WIDTH = 64;
    localparam int MACRO_DEPTH = 128;
    localparam int MACRO_ADDR_W = 7;
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILE_WIDTH = COLS * MACRO_WIDTH;
    localparam int TILE_ADDR_W = ADDR_W + MACRO_ADDR_W;

    logic wr_valid_s1;
    logic [ADDR_W-1:0] wr_addr_s1;
    logic [WIDTH-1:0] wr_data_s1;
    logic [TILE_ADDR_W-1:0] tile_wr_addr;
    logic [ROW_W-1:0] tile_wr_row;
    logic [MACRO_ADDR_W-1:0] tile_wr_word;
    logic [TILE_WIDTH-1:0] tile_wr_data;
    logic [TILE_ADDR_W-1:0] tile_rd_addr;
    logic [ROW_W-1:0] tile_rd_row;
    logic [MACRO_ADDR_W-1:0] tile_rd_word;
    logic [TILE_WIDTH-1:0] tile_rd_data[ROWS];
    logic rd_bypass;
    logic rd_valid_s1;
    logic rd_bypass_s1;
    logic [WIDTH-1:0] rd_data_s1;
    logic [WIDTH-1:0] rd_hold_q;

    // Delay every write by one cycle. A read of the address written in the
    // same cycle then finds the old word in the macro, as in the flop array,
    // and a read one cycle after a write takes the word from this register
    // because the macro output is undefined when both ports meet. A reset
    // drops the write of the cycle before it, so the contents are defined
    // only up to the writes made two cycles before a reset.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_valid_s1 <= 1'b0;
      end else begin
        wr_valid_s1 <= wr_en;
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en) begin
        wr_addr_s1 <= wr_addr;
        wr_data_s1 <= wr_data;
      end
    end

    // Split the addresses into macro row and word
    assign tile_wr_addr = TILE_ADDR_W'(wr_addr_s1);
    assign tile_wr_row  = ROW_W'(tile_wr_addr[TILE_ADDR_W-1:MACRO_ADDR_W]);
    assign tile_wr_word = tile_wr_addr[MACRO_ADDR_W-1:0];
    assign tile_wr_data = TILE_WIDTH'(wr_data_s1);
    assign tile_rd_addr = TILE_ADDR_W'(rd_addr);
    assign tile_rd_row  = ROW_W'(tile_rd_addr[TILE_ADDR_W-1:MACRO_ADDR_W]);
    assign tile_rd_word = tile_rd_addr[MACRO_ADDR_W-1:0];

    // Drive the macro write pins from falling-edge copies. The macro still
    // writes at the same rising edge, but its write pins gain half a period
    // of hold, because the clock tree reaches the macro clock pins up to
    // 120 ps later than the flops that feed them at the fast corner.
    logic [ROWS-1:0] row_wen_s1;
    logic [ROWS-1:0] row_wen_s1n;
    logic [MACRO_ADDR_W-1:0] tile_wr_word_s1n;
    logic [TILE_WIDTH-1:0] tile_wr_data_s1n;

    for (genvar row = 0; row < ROWS; row++) begin : g_row_wen
      assign row_wen_s1[row] = wr_valid_s1 && (tile_wr_row == ROW_W'(row));
    end : g_row_wen

    always_ff @(negedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_wen_s1n <= '0;
      end else begin
        row_wen_s1n <= row_wen_s1;
      end
    end

    always_ff @(negedge clk) begin
      if (wr_valid_s1) begin
        tile_wr_word_s1n <= tile_wr_word;
        tile_wr_data_s1n <= tile_wr_data;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ren;

      assign row_ren = rd_en && (tile_rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_ren),
            .wen_in   (row_wen_s1n[row]),
            .raddr_in (tile_rd_word),
            .waddr_in (tile_wr_word_s1n),
            .wdata_in (tile_wr_data_s1n[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rdata_out(tile_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end : g_col
    end : g_row

    // Track the read in flight
    assign rd_bypass = wr_valid_s1 && (wr_addr_s1 == rd_addr);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_s1 <= 1'b0;
      end else begin
        rd_valid_s1 <= rd_en;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_bypass_s1 <= rd_bypass;
      end
    end

    // Select the row read
    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] rd_row_s1;

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_s1 <= tile_rd_row;
        end
      end

      assign rd_data_s1 = tile_rd_data[rd_row_s1][WIDTH-1:0];
    end else begin : g_row_one
      assign rd_data_s1 = tile_rd_data[0][WIDTH-1:0];
    end

    // Hold the read data until the next read. The macro output is defined
    // only in the cycle after a read, so it is captured before it changes.
    always_ff @(posedge clk) begin
      if (rd_en && rd_bypass) begin
        rd_hold_q <= wr_data_s1;
      end else if (rd_valid_s1 && !rd_bypass_s1) begin
        rd_hold_q <= rd_data_s1;
      end
    end

    assign rd_data = (rd_valid_s1 && !rd_bypass_s1) ? rd_data_s1 : rd_hold_q;
  end : g_macro
`endif

endmodule
