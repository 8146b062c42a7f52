# Gradient flush engine with a behavioural collect side, read memory and output writer

TESTS += grad-flush

GRAD_DIR   := dv/unit/grad
GRAD_BUILD := $(BUILD)/grad
GRAD_FLUSH_SEEDS := 1 2
# The unit's files in rtl/fsh.f order, read when the recipe runs
GRAD_FLUSH_RTL = $(filter rtl/fsh_pkg.sv rtl/fsh_grad_flush_pkg.sv rtl/fsh_fifo.sv \
                   rtl/fsh_ram_1r1w.sv rtl/fsh_lzc.sv rtl/fsh_fp32_add.sv rtl/fsh_fp32_round.sv \
                   rtl/fsh_grad_wtab.sv rtl/fsh_grad_land.sv rtl/fsh_grad_sum.sv \
                   rtl/fsh_grad_flush.sv,$(shell cat rtl/fsh.f))
GRAD_FLUSH_CHK = dv/chk/fsh_fifo_chk.sv dv/chk/fsh_ram_1r1w_chk.sv dv/chk/fsh_grad_wtab_chk.sv \
                 dv/chk/fsh_grad_land_chk.sv dv/chk/fsh_grad_sum_chk.sv dv/chk/fsh_grad_flush_chk.sv
# Build name, parameters, then seeds
GRAD_FLUSH_CONFIGS := two:-GNUM_RD_PORTS=2:1:2 one:-GNUM_RD_PORTS=1:3

.PHONY: test-grad-flush
test-grad-flush:
	@mkdir -p $(GRAD_BUILD)
	@for f in rtl/fsh_grad_flush.sv rtl/fsh_grad_sum.sv rtl/fsh_grad_land.sv rtl/fsh_grad_wtab.sv; do \
	  if ! echo " $(GRAD_FLUSH_RTL) " | grep -q " $$f "; then \
	    echo "FAIL grad-flush: $$f is not listed in rtl/fsh.f"; exit 1; fi; done
	@for cfg in $(GRAD_FLUSH_CONFIGS); do \
	  name=$${cfg%%:*}; params=$$(echo $${cfg#*:} | tr ':' '\n' | grep '^-G' | tr '\n' ' '); \
	  seeds=$$(echo $${cfg#*:} | tr ':' '\n' | grep -v '^-G' | tr '\n' ' '); \
	  echo "grad-flush: building the $$name build ($$params)"; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_grad_flush $$params \
	    -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" \
	    -Mdir $(GRAD_BUILD)/obj_flush_$$name -o tb_grad_flush $(GRAD_FLUSH_RTL) $(GRAD_FLUSH_CHK) \
	    $(GRAD_DIR)/tb_grad_flush.sv $(CURDIR)/$(GRAD_DIR)/grad_fp32.c \
	    > $(GRAD_BUILD)/build_flush_$$name.log 2>&1 || \
	    { tail -40 $(GRAD_BUILD)/build_flush_$$name.log; echo "FAIL grad-flush: $$name build"; exit 1; }; \
	  for seed in $$seeds; do \
	    log=$(GRAD_BUILD)/run_flush_$${name}_$$seed.log; \
	    echo "grad-flush: running the $$name build, seed $$seed"; \
	    rm -f $$log.rc; \
	    { $(GRAD_BUILD)/obj_flush_$$name/tb_grad_flush $(VLT_RUN) +verilator+seed+$$seed; \
	      echo $$? > $$log.rc; } 2>&1 | tee $$log; \
	    if [ "$$(cat $$log.rc)" != 0 ] || ! grep -q '^PASS grad_flush' $$log || \
	       grep -q '^ERROR\|^%Error\|Assertion failed' $$log; then \
	      echo "FAIL grad-flush: $$name build, seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS grad-flush"
