# Reorder buffer window layout equivalence

# Map the small register arrays to flops, so that their words match by name
# whatever order the read ports were elaborated in
[gold]
read_verilog -sv -lib @MACROS@/fakeram7_256x32.sv @MACROS@/fakeram7_256x256.sv @MACROS@/fakeram7_64x256.sv @MACROS@/fakeregfile_128x64.sv
read_slang -D FSH_ASAP7_MACROS --dir-prefix @GOLD@/ -f @GOLD@/rtl/fsh.f --top fsh_rob_win -G NUM_RD_PORTS=1
prep -top fsh_rob_win
memory_map

[gate]
read_verilog -sv -lib @MACROS@/fakeram7_256x32.sv @MACROS@/fakeram7_256x256.sv @MACROS@/fakeram7_64x256.sv @MACROS@/fakeregfile_128x64.sv
read_slang -D FSH_ASAP7_MACROS --dir-prefix @GATE@/ -f @GATE@/rtl/fsh.f --top fsh_rob_win -G NUM_RD_PORTS=1
prep -top fsh_rob_win
memory_map
# Hide the RAM wrappers' pin nets. Without DIRECT_SELECT they are second
# names of the falling-edge copies, and eqy refuses a second match of a bit.
rename -hide w:*row_ce_pin w:*tile_word_pin

# Prove all bits of a register or net in one partition
[collect fsh_rob_win]
join *

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
