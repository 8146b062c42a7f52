# Hot-row cache layout equivalence

# Flatten both trees, because the fill engine is one module in some commits
# and a module with three submodules in others. Map the small register arrays
# to flops, so that their words match by name whatever order the read ports
# were elaborated in.
[gold]
read_verilog -sv -lib @MACROS@/fakeram7_256x32.sv @MACROS@/fakeregfile_128x64.sv
read_slang -D FSH_ASAP7_MACROS --dir-prefix @GOLD@/ -f @GOLD@/rtl/fsh.f --top fsh_hot
prep -top fsh_hot
flatten
memory_map

[gate]
read_verilog -sv -lib @MACROS@/fakeram7_256x32.sv @MACROS@/fakeregfile_128x64.sv
read_slang -D FSH_ASAP7_MACROS --dir-prefix @GATE@/ -f @GATE@/rtl/fsh.f --top fsh_hot
prep -top fsh_hot
flatten
memory_map

# Match the fill engine's registers and list RAM where only one tree places
# them in a submodule
[match fsh_hot]
gold-match u_fill.*_q u_fill.u_list.\1_q
gold-match u_fill.*_q u_fill.u_entry.\1_q
gold-match u_fill.*_q u_fill.u_rows.\1_q
gold-match u_fill.u_list_ram.* u_fill.u_list.u_list_ram.\1

# Prove all bits of a register or net in one partition
[collect fsh_hot]
join *

# Try each of the thousand small partitions with Yosys's own SAT first,
# because starting SymbiYosys for every one takes most of the run time.
# Partitions that it cannot decide go to SymbiYosys.
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
