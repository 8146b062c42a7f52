// One-read one-write RAM wrapper

module fsh_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  logic                                         clk,
    input  logic                                         wr_en,
    input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input  logic [                            WIDTH-1:0] wr_data,
    input  logic                                         rd_en,
    input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output logic [                            WIDTH-1:0] rd_data
);

`ifdef FSH_ASAP7_MACROS

  // Stop elaboration until the macro mapping exists
  $error("fsh_ram_1r1w: no ASAP7 macro mapping for %0d x %0d", DEPTH, WIDTH);

`else

  if (1) begin : g_model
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

`endif

endmodule
