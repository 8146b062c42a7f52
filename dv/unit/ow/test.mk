# Output writer with a behavioural flatten unit and write memory

TESTS += ow

OW_DIR   := dv/unit/ow
OW_BUILD := $(BUILD)/ow
OW_SEEDS := 1 2
OW_RTL   := rtl/fsh_pkg.sv rtl/fsh_fifo.sv rtl/fsh_rst_sync.sv rtl/fsh_ow_grad.sv rtl/fsh_ow.sv
OW_CHK   := dv/chk/fsh_fifo_chk.sv dv/chk/fsh_rst_sync_model.sv dv/chk/fsh_axi_wr_chk.sv \
            dv/chk/fsh_ow_chk.sv

.PHONY: test-ow
test-ow:
	@mkdir -p $(OW_BUILD)
	@echo "ow: building"
	@$(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_ow \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
	  -Mdir $(OW_BUILD)/obj -o tb_ow $(OW_RTL) $(OW_CHK) $(OW_DIR)/tb_ow.sv \
	  > $(OW_BUILD)/build.log 2>&1 || \
	  { cat $(OW_BUILD)/build.log; echo "FAIL ow: build"; exit 1; }
	@for seed in $(OW_SEEDS); do \
	  echo "ow: running seed $$seed"; \
	  rm -f $(OW_BUILD)/run_$$seed.rc; \
	  { $(OW_BUILD)/obj/tb_ow $(VLT_RUN) +verilator+seed+$$seed; \
	    echo $$? > $(OW_BUILD)/run_$$seed.rc; } 2>&1 | tee $(OW_BUILD)/run_$$seed.log; \
	  if [ "$$(cat $(OW_BUILD)/run_$$seed.rc)" != 0 ] || \
	     ! grep -q '^PASS ow' $(OW_BUILD)/run_$$seed.log || \
	     grep -q '^ERROR\|^%Error\|Assertion failed' $(OW_BUILD)/run_$$seed.log; then \
	    echo "FAIL ow: seed $$seed"; exit 1; \
	  fi; \
	done
	@echo "PASS ow"
