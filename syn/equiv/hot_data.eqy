# Cache data store layout equivalence

# Map the small register arrays to flops, so that their words match by name
# whatever order the read ports were elaborated in
[gold]
read_verilog -sv -lib @MACROS@/fakeram7_256x32.sv @MACROS@/fakeregfile_128x64.sv
read_slang -D FSH_ASAP7_MACROS --dir-prefix @GOLD@/ -f @GOLD@/rtl/fsh.f --top fsh_hot_data
prep -top fsh_hot_data
memory_map

[gate]
read_verilog -sv -lib @MACROS@/fakeram7_256x32.sv @MACROS@/fakeregfile_128x64.sv
read_slang -D FSH_ASAP7_MACROS --dir-prefix @GATE@/ -f @GATE@/rtl/fsh.f --top fsh_hot_data
prep -top fsh_hot_data
memory_map

# Prove all bits of a register or net in one partition
[collect fsh_hot_data]
join *

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
