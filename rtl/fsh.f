rtl/fsh_pkg.sv
rtl/fsh_top.sv
