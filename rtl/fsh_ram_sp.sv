// Single-port RAM wrapper

module fsh_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input  logic                                         clk,
    input  logic                                         en,
    input  logic                                         we,
    input  logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  logic [                            WIDTH-1:0] wdata,
    output logic [                            WIDTH-1:0] rdata
);

`ifdef FSH_ASAP7_MACROS

  // Stop elaboration until the macro mapping exists
  $error("fsh_ram_sp: no ASAP7 macro mapping for %0d x %0d", DEPTH, WIDTH);

`else

  if (1) begin : g_model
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

`endif

endmodule
