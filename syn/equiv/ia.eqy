# Interaction array layout equivalence

# Map the small register arrays to flops, so that their words match by name
# whatever order the read ports were elaborated in
[gold]
read_verilog -sv -lib @MACROS@/fakeram7_256x32.sv @MACROS@/fakeram7_256x256.sv @MACROS@/fakeram7_64x256.sv @MACROS@/fakeregfile_128x64.sv
read_slang -D FSH_ASAP7_MACROS --dir-prefix @GOLD@/ -f @GOLD@/rtl/fsh.f --top fsh_ia -G ARRAY_N=2 -G D_MAX=16 -G F_MAX=6
prep -top fsh_ia
memory_map

[gate]
read_verilog -sv -lib @MACROS@/fakeram7_256x32.sv @MACROS@/fakeram7_256x256.sv @MACROS@/fakeram7_64x256.sv @MACROS@/fakeregfile_128x64.sv
read_slang -D FSH_ASAP7_MACROS --dir-prefix @GATE@/ -f @GATE@/rtl/fsh.f --top fsh_ia -G ARRAY_N=2 -G D_MAX=16 -G F_MAX=6
prep -top fsh_ia
memory_map
# Hide the RAM wrappers' pin nets. Without DIRECT_SELECT they are second
# names of the falling-edge copies, and eqy refuses a second match of a bit.
rename -hide w:*row_ce_pin w:*tile_word_pin

# Leave the ECC_UE merge unmatched. Part of it is the sample copy's own net in
# the gold tree and a mux with equal inputs in the gate tree, and a cut there
# gives a false mismatch.
[match fsh_ia]
gold-nomatch u_feed.merged

# Prove all bits of a register or net in one partition
[collect fsh_ia]
join *

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
