// ASAP7 sequential cells for Verilator

// The PDK models of these cells clock their state through the delayed nets
// of their timing checks and through UDP tables, and Verilator supports
// neither, so the netlist simulation with Verilator uses these instead.
// Icarus runs the PDK models unchanged.

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(negedge CLK) Q <= D;
endmodule

module DHLx1_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @* if (CLK) Q = D;
endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @* if (CLK) Q = D;
endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @* if (CLK) Q = D;
endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @* if (!CLK) Q = D;
endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @* if (!CLK) Q = D;
endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @* if (!CLK) Q = D;
endmodule
