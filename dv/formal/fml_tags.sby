[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

# The fill engine's outputs to the tag store are cut free, and its
# obligations there, checked by the bounded proof, are assumed
[script]
--pycode-begin--
rtl = [l.split("/")[-1] for l in open("../../rtl/fsh.f").read().split()
       if l.split("/")[-1].startswith("fsh_hot")]
output("read_slang -D FORMAL -D FML_FILL_FREE --top fml_hot_top fsh_pkg.sv fsh_secded_pkg.sv "
       "fsh_secded_enc.sv fsh_secded_dec.sv fsh_fifo.sv fsh_ram_sp.sv fsh_ram_1r1w.sv " +
       " ".join(rtl) + " fml_hot_chk.sv fml_reset.sv fml_hot_top.sv")
--pycode-end--
prep -top fml_hot_top
select -set fill_out w:u_hot.fill_active w:u_hot.fill_tag_rd_en w:u_hot.fill_tag_rd_set w:u_hot.u_tags.tag_wr_en w:u_hot.u_tags.tag_wr_set w:u_hot.u_tags.tag_wr_way w:u_hot.u_tags.tag_wr_tag w:u_hot.u_tags.side_wr_en w:u_hot.u_tags.side_wr_set w:u_hot.u_tags.side_wr_way w:u_hot.u_tags.side_wr_data w:u_hot.u_tags.alloc_en w:u_hot.u_tags.alloc_set w:u_hot.u_tags.alloc_way w:u_hot.u_tags.done_en w:u_hot.u_tags.done_ok w:u_hot.u_tags.done_set w:u_hot.u_tags.done_way w:u_hot.u_tags.unpin_en w:u_hot.u_tags.unpin_set w:u_hot.u_tags.unpin_ways w:u_hot.u_tags.free_failed w:u_hot.u_tags.clear_all
select -assert-count 23 @fill_out
cutpoint @fill_out
select -assert-count 3 c:*a_hot_alloc_free c:*a_hot_done_busy c:*a_hot_update_in_job
chformal -assert2assume c:*a_hot_alloc_free c:*a_hot_done_busy c:*a_hot_update_in_job
chformal -remove c:*a_hot_write_free
opt_clean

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
fml_hot_chk.sv
fml_reset.sv
fml_hot_top.sv
