// Port budget hold netlist

module fsh_sdc_hold (
  clk,
  in_data,
  out_data
);
  input clk;
  input in_data;
  output out_data;

  wire flop_out_data_n;

  DFFHQNx1_ASAP7_75t_R u_flop (
    .CLK(clk),
    .D(in_data),
    .QN(flop_out_data_n)
  );

  INVx1_ASAP7_75t_R u_inv (
    .A(flop_out_data_n),
    .Y(out_data)
  );
endmodule
