[options]
mode prove
depth 1
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --blackboxed-module fsh_ia_pe --blackboxed-module fsh_ia_comb --top fml_ia_top fsh_pkg.sv fsh_spec_pkg.sv fml_pkg.sv fsh_fifo.sv fsh_lzc.sv fsh_fp32_round.sv fsh_fp32_mul_core.sv fsh_bf16_mul.sv fsh_fp32_add.sv fsh_ia_seq.sv fsh_ia_feed.sv fsh_ia_pe.sv fsh_ia_comb.sv fsh_ia_out.sv fsh_ia.sv fsh_spec_k_check.sv fml_ia_model.sv fml_ia_chk.sv fml_spad_stub.sv fml_reset.sv fml_ia_top.sv
cutpoint -blackbox
prep -top fml_ia_top

[files]
../../rtl/fsh_pkg.sv
../../rtl/fsh_fifo.sv
../../rtl/fsh_lzc.sv
../../rtl/fsh_fp32_round.sv
../../rtl/fsh_fp32_mul_core.sv
../../rtl/fsh_bf16_mul.sv
../../rtl/fsh_fp32_add.sv
../../rtl/fsh_ia_seq.sv
../../rtl/fsh_ia_feed.sv
../../rtl/fsh_ia_pe.sv
../../rtl/fsh_ia_comb.sv
../../rtl/fsh_ia_out.sv
../../rtl/fsh_ia.sv
../../dv/spec/fsh_spec_pkg.sv
../../dv/spec/fsh_spec_k_check.sv
fml_pkg.sv
fml_ia_time.svh
fml_ia_model.sv
fml_ia_chk.sv
fml_spad_stub.sv
fml_reset.sv
fml_ia_top.sv
