[options]
mode bmc
depth 18
timeout 700

[engines]
smtbmc bitwuzla

# Gate-level netlist, because the SMT back end takes a word-level path through
# the release arbiter for a loop
[script]
read_slang -D FORMAL --top fml_win_top fsh_pkg.sv fsh_fifo.sv fsh_rr_arb.sv fsh_ram_1r1w.sv fsh_rob_bagq.sv fsh_rob_win.sv fml_rob_chk.sv fml_win_top.sv
prep -top fml_win_top
memory_map
opt -fast
techmap
opt -fast

[files]
../../rtl/fsh_fifo.sv
../../rtl/fsh_rr_arb.sv
../../rtl/fsh_ram_1r1w.sv
../../rtl/fsh_rob_bagq.sv
../../rtl/fsh_rob_win.sv
fml_rob_chk.sv
fml_win_top.sv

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
