[options]
mode prove
depth 1
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fml_id_top fsh_pkg.sv fsh_fifo.sv fsh_skid.sv fsh_rr_arb.sv fsh_ram_1r1w.sv fsh_issue.sv fsh_rob_rport.sv fml_rd_mem.sv fml_id_chk.sv fml_reset.sv fml_id_top.sv
prep -top fml_id_top

[files]
../../rtl/fsh_pkg.sv
../../rtl/fsh_fifo.sv
../../rtl/fsh_skid.sv
../../rtl/fsh_rr_arb.sv
../../rtl/fsh_ram_1r1w.sv
../../rtl/fsh_issue.sv
../../rtl/fsh_rob_rport.sv
fml_rd_mem.sv
fml_id_chk.sv
fml_reset.sv
fml_id_top.sv
