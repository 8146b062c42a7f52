# Pooled-vector scratchpad

TESTS += spad

SPAD_DIR   := dv/unit/spad
SPAD_BUILD := $(BUILD)/spad
SPAD_SEEDS := 1 2
SPAD_RTL   := rtl/fsh_pkg.sv rtl/fsh_secded_pkg.sv rtl/fsh_secded_enc.sv rtl/fsh_secded_dec.sv \
              rtl/fsh_ram_sp.sv rtl/fsh_spad.sv
SPAD_CHK   := dv/chk/fsh_ram_sp_chk.sv dv/chk/fsh_spad_chk.sv
SPAD_TB    := $(SPAD_DIR)/tb_spad_env.sv $(SPAD_DIR)/tb_spad.sv

# The three builds share one binary. Modules are kept out of line so that the
# RAM and SECDED instances share their code, and the C++ is compiled without
# optimization because the runs are short.
SPAD_VLT_FLAGS := -fno-inline --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

.PHONY: test-spad
test-spad:
	@mkdir -p $(SPAD_BUILD)
	@echo "spad: building N = 16, 8, 2 and the 32-lane layout build"
	@$(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_spad \
	  $(SPAD_VLT_FLAGS) \
	  -Mdir $(SPAD_BUILD)/obj -o tb_spad $(SPAD_RTL) $(SPAD_CHK) $(SPAD_TB) \
	  > $(SPAD_BUILD)/build.log 2>&1 || \
	  { cat $(SPAD_BUILD)/build.log; echo "FAIL spad: build"; exit 1; }
	@for seed in $(SPAD_SEEDS); do \
	  echo "spad: running seed $$seed"; \
	  { $(SPAD_BUILD)/obj/tb_spad $(VLT_RUN) +verilator+seed+$$seed; \
	    echo $$? > $(SPAD_BUILD)/run_$$seed.rc; } 2>&1 | tee $(SPAD_BUILD)/run_$$seed.log; \
	  if [ "$$(cat $(SPAD_BUILD)/run_$$seed.rc)" != 0 ] || \
	     ! grep -q '^PASS spad' $(SPAD_BUILD)/run_$$seed.log || \
	     grep -q '^ERROR\|^%Error\|Assertion failed' $(SPAD_BUILD)/run_$$seed.log; then \
	    echo "FAIL spad: seed $$seed"; exit 1; \
	  fi; \
	done
	@echo "PASS spad"
