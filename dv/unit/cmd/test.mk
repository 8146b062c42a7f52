# Command processor: registers, descriptor fetch and checks, completion queue

TESTS += cmd

CMD_DIR     := dv/unit/cmd
CMD_BUILD   := $(BUILD)/cmd
CMD_SEEDS   := 1 2
CMD_SMALL   := -GNUM_RD_PORTS=1 -GIDS_PER_PORT=4 -GARRAY_N=8 -GD_MAX=64 -GF_MAX=16 \
               -GHOT_SETS=128 -GHOT_WAYS=4 -GHOT_BEATS=512 -GGRAD_WORDS=64 -GGRAD_SETS=32
CMD_RTL     := rtl/fsh_pkg.sv rtl/fsh_fifo.sv rtl/fsh_ram_1r1w.sv rtl/fsh_rst_sync.sv \
               rtl/fsh_cmd_regs.sv rtl/fsh_cmd_fetch.sv rtl/fsh_cmd.sv
CMD_CHK     := dv/chk/fsh_fifo_chk.sv dv/chk/fsh_ram_1r1w_chk.sv dv/chk/fsh_cmd_regs_chk.sv \
               dv/chk/fsh_cmd_fetch_chk.sv dv/chk/fsh_cmd_chk.sv
CMD_TB      := $(CMD_DIR)/tb_cmd_pkg.sv $(CMD_DIR)/tb_cmd_creq.sv $(CMD_DIR)/tb_cmd_idx.sv \
               $(CMD_DIR)/tb_cmd_ow.sv $(CMD_DIR)/tb_cmd_hot.sv $(CMD_DIR)/tb_cmd_grad.sv \
               $(CMD_DIR)/tb_cmd.sv

# The runs take seconds and each build minutes, so the C++ is compiled without
# optimization, and the testbench's loops stay rolled.
CMD_VLT_FLAGS := $(CMD_DIR)/cmd.vlt --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0"

.PHONY: test-cmd
test-cmd:
	@mkdir -p $(CMD_BUILD)
	@for build in default small; do \
	  if [ $$build = small ]; then params="$(CMD_SMALL)"; else params=""; fi; \
	  echo "cmd: building the $$build build"; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_cmd $$params $(CMD_VLT_FLAGS) \
	    -Mdir $(CMD_BUILD)/obj_$$build -o tb_cmd $(CMD_RTL) $(CMD_CHK) $(CMD_TB) \
	    > $(CMD_BUILD)/build_$$build.log 2>&1 || \
	    { cat $(CMD_BUILD)/build_$$build.log; echo "FAIL cmd: $$build build"; exit 1; }; \
	  for seed in $(CMD_SEEDS); do \
	    echo "cmd: running the $$build build, seed $$seed"; \
	    { $(CMD_BUILD)/obj_$$build/tb_cmd $(VLT_RUN) +verilator+seed+$$seed; \
	      echo $$? > $(CMD_BUILD)/run_$${build}_$$seed.rc; } 2>&1 | \
	      tee $(CMD_BUILD)/run_$${build}_$$seed.log; \
	    if [ "$$(cat $(CMD_BUILD)/run_$${build}_$$seed.rc)" != 0 ] || \
	       ! grep -q '^PASS cmd' $(CMD_BUILD)/run_$${build}_$$seed.log; then \
	      echo "FAIL cmd: $$build build, seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS cmd"
