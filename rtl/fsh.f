rtl/fsh_pkg.sv
rtl/fsh_secded_pkg.sv
rtl/fsh_secded_enc.sv
rtl/fsh_secded_dec.sv
rtl/fsh_fifo.sv
rtl/fsh_skid.sv
rtl/fsh_rr_arb.sv
rtl/fsh_rst_sync.sv
rtl/fsh_ram_sp.sv
rtl/fsh_ram_1r1w.sv
rtl/fsh_top.sv
