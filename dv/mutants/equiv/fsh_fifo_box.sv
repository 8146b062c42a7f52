// FIFO ports for equivalence runs

// The FIFO is left as a black box on both sides. It is the same module in the
// original and the mutant, and its inputs are compared, so its outputs agree.
module fsh_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);
endmodule
