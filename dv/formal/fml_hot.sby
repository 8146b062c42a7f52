[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 18
timeout 900

[engines]
smtbmc bitwuzla

# The cache's sources are taken from the file list in their order, so the
# proof follows any split of its modules
[script]
--pycode-begin--
rtl = [l.split("/")[-1] for l in open("../../rtl/fsh.f").read().split()
       if l.split("/")[-1].startswith("fsh_hot")]
output("read_slang -D FORMAL -D FML_NO_ROWS --top fml_hot_top fsh_pkg.sv fsh_secded_pkg.sv fsh_secded_enc.sv "
       "fsh_secded_dec.sv fsh_fifo.sv fsh_ram_sp.sv fsh_ram_1r1w.sv " + " ".join(rtl) +
       " fsh_hot_fill_chk.sv fml_hot_chk.sv fml_reset.sv fml_hot_top.sv")
--pycode-end--
prep -top fml_hot_top
select -assert-count 2 c:*a_hot_hit c:*a_hot_one_way
chformal -remove c:*a_hot_hit c:*a_hot_one_way

[files]
../../rtl/fsh_pkg.sv
../../rtl/fsh_secded_pkg.sv
../../rtl/fsh_secded_enc.sv
../../rtl/fsh_secded_dec.sv
../../rtl/fsh_fifo.sv
../../rtl/fsh_ram_sp.sv
../../rtl/fsh_ram_1r1w.sv
--pycode-begin--
for line in open("../../rtl/fsh.f").read().split():
    if line.split("/")[-1].startswith("fsh_hot"):
        output("../../" + line)
--pycode-end--
../chk/fsh_hot_fill_chk.sv
fml_hot_chk.sv
fml_reset.sv
fml_hot_top.sv
