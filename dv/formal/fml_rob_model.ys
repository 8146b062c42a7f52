# Release-order proof model

read_slang -D FORMAL --top fml_rob_top fsh_pkg.sv fsh_fifo.sv fsh_skid.sv fsh_rr_arb.sv fsh_ram_1r1w.sv fsh_issue.sv fsh_rob_rport.sv fsh_rob_bagq.sv fsh_rob_win.sv fsh_rob.sv fml_rd_mem.sv fml_id_chk.sv fml_rob_chk.sv fml_reset.sv fml_rob_top.sv
prep -top fml_rob_top
chformal -remove a:src=fml_id_chk.sv:*

# Free the read data and the scale and bias words, and map the window's
# small arrays to flops, because the SMT back end sees a loop through the
# slot array's read ports that the netlist does not have
cutpoint t:$mem_v2 n:*g_bank* n:*u_scale_bias* %u n:*u_hot_scale_bias* %u %i
memory_map t:$mem_v2 n:*u_win.slot_* %i
opt -fast
