[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc bitwuzla

# The read data and the scale and bias words are free, and the window's
# small arrays become flops, because the SMT back end sees a loop through
# the slot array's read ports that the netlist does not have
[script]
read_slang -D FORMAL --top fml_rob_top fsh_pkg.sv fsh_fifo.sv fsh_skid.sv fsh_rr_arb.sv fsh_ram_1r1w.sv fsh_issue.sv fsh_rob_rport.sv fsh_rob_bagq.sv fsh_rob_win.sv fsh_rob.sv fml_rd_mem.sv fml_id_chk.sv fml_rob_chk.sv fml_rob_top.sv
prep -top fml_rob_top
chformal -remove a:src=*fml_id_chk.sv*
cutpoint t:$mem_v2 n:*g_bank* n:*u_scale_bias* %u %i
memory_map t:$mem_v2 n:*u_win.slot_* %i
opt -fast

[files]
../../rtl/fsh_fifo.sv
../../rtl/fsh_skid.sv
../../rtl/fsh_rr_arb.sv
../../rtl/fsh_ram_1r1w.sv
../../rtl/fsh_issue.sv
../../rtl/fsh_rob_rport.sv
../../rtl/fsh_rob_bagq.sv
../../rtl/fsh_rob_win.sv
../../rtl/fsh_rob.sv
fml_rd_mem.sv
fml_id_chk.sv
fml_rob_chk.sv
fml_rob_top.sv

# Row table, data store and bag queue at 16, 64 and 8 entries
[file fsh_pkg.sv]
--pycode-begin--
import re
text = open("../../rtl/fsh_pkg.sv").read()
for name, value in (("ROB_ENTRIES", 16), ("ROB_PORT_BEATS", 64), ("ROB_BAG_QUEUE", 8)):
    text, count = re.subn(r"(localparam int %s = )\d+;" % name, r"\g<1>%d;" % value, text)
    assert count == 1, name
for line in text.splitlines():
    output(line)
--pycode-end--
