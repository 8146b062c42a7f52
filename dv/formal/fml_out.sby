[options]
mode prove
depth 1
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top fml_out_top fsh_pkg.sv fsh_spec_pkg.sv fml_pkg.sv fsh_fifo.sv fsh_ram_sp.sv fsh_bf16_to_fp32.sv fsh_fp32_to_bf16.sv fsh_flat.sv fsh_spec_k_check.sv fml_ia_model.sv fml_spad_stub.sv fml_flat_shadow.sv fml_flat_chk.sv fml_reset.sv fml_out_top.sv
prep -top fml_out_top

[files]
../../rtl/fsh_pkg.sv
../../rtl/fsh_fifo.sv
../../rtl/fsh_ram_sp.sv
../../rtl/fsh_bf16_to_fp32.sv
../../rtl/fsh_fp32_to_bf16.sv
../../rtl/fsh_flat.sv
../../dv/spec/fsh_spec_pkg.sv
../../dv/spec/fsh_spec_k_check.sv
fml_pkg.sv
fml_ia_time.svh
fml_ia_model.sv
fml_spad_stub.sv
fml_flat_shadow.sv
fml_flat_chk.sv
fml_reset.sv
fml_out_top.sv
