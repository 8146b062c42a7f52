# Pinned hot-row cache

TESTS += hot

HOT_DIR   := dv/unit/hot
HOT_BUILD := $(BUILD)/hot
# The unit's files in rtl/fsh.f order, read when the recipe runs
HOT_RTL    = $(filter rtl/fsh_pkg.sv rtl/fsh_secded% rtl/fsh_fifo.sv rtl/fsh_skid.sv \
               rtl/fsh_ram_sp.sv rtl/fsh_ram_1r1w.sv rtl/fsh_hot%,$(shell cat rtl/fsh.f))
HOT_CHK    = dv/chk/fsh_fifo_chk.sv dv/chk/fsh_skid_chk.sv dv/chk/fsh_ram_sp_chk.sv \
             dv/chk/fsh_ram_1r1w_chk.sv $(sort $(wildcard dv/chk/fsh_hot*_chk.sv))
# Build name, parameters, then seeds
HOT_CONFIGS := default:-GHOT_SETS=256:-GHOT_WAYS=4:-GHOT_BEATS=1024:-GD_MAX=256:1:2 \
               small:-GHOT_SETS=128:-GHOT_WAYS=4:-GHOT_BEATS=512:-GD_MAX=64:3 \
               mid:-GHOT_SETS=64:-GHOT_WAYS=2:-GHOT_BEATS=256:-GD_MAX=128:4

# The runs take seconds and each build minutes, so the C++ is compiled without
# optimization. Loops stay rolled, because the testbench's tasks are inlined at
# every call and their unrolled loops more than doubled the C++.
HOT_VLT_FLAGS := $(HOT_DIR)/hot.vlt --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0"

.PHONY: test-hot
test-hot:
	@mkdir -p $(HOT_BUILD)
	@if ! echo " $(HOT_RTL) " | grep -q ' rtl/fsh_hot.sv '; then \
	  echo "FAIL hot: rtl/fsh_hot.sv is not listed in rtl/fsh.f"; exit 1; fi
	@for cfg in $(HOT_CONFIGS); do \
	  name=$${cfg%%:*}; params=$$(echo $${cfg#*:} | tr ':' '\n' | grep '^-G' | tr '\n' ' '); \
	  seeds=$$(echo $${cfg#*:} | tr ':' '\n' | grep -v '^-G' | tr '\n' ' '); \
	  echo "hot: building the $$name build ($$params)"; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_hot $$params $(HOT_VLT_FLAGS) \
	    -Mdir $(HOT_BUILD)/obj_$$name -o tb_hot $(HOT_RTL) $(HOT_CHK) $(HOT_DIR)/tb_hot.sv \
	    > $(HOT_BUILD)/build_$$name.log 2>&1 || \
	    { tail -40 $(HOT_BUILD)/build_$$name.log; echo "FAIL hot: $$name build"; exit 1; }; \
	  for seed in $$seeds; do \
	    log=$(HOT_BUILD)/run_$${name}_$$seed.log; \
	    echo "hot: running the $$name build, seed $$seed"; \
	    rm -f $$log.rc; \
	    { $(HOT_BUILD)/obj_$$name/tb_hot $(VLT_RUN) +verilator+seed+$$seed; \
	      echo $$? > $$log.rc; } 2>&1 | tee $$log; \
	    if [ "$$(cat $$log.rc)" != 0 ] || ! grep -q '^PASS hot' $$log || \
	       grep -q '^ERROR\|^%Error\|Assertion failed' $$log; then \
	      echo "FAIL hot: $$name build, seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS hot"
