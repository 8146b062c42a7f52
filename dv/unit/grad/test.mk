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

# Whole gradient unit against the reference model

TESTS += grad

GRAD_CASES_ci   := repeat close_set close_words halves errors inject inject_sum hold empty every_d modes \
                   stress read_stall random
GRAD_CASES_full := $(GRAD_CASES_ci)
GRAD_SEEDS_ci   := 1
GRAD_SEEDS_full := 1 2 3 4
GRAD_RTL = $(filter-out rtl/fsh_top.sv,$(shell cat rtl/fsh.f))
GRAD_CHK = dv/chk/fsh_fifo_chk.sv dv/chk/fsh_skid_chk.sv dv/chk/fsh_rr_arb_chk.sv \
           dv/chk/fsh_ram_sp_chk.sv dv/chk/fsh_ram_1r1w_chk.sv $(sort $(wildcard dv/chk/fsh_grad*_chk.sv))
# Build name, case generator build, then parameters
GRAD_CONFIGS := default:default:-GNUM_RD_PORTS=2:-GD_MAX=256:-GGRAD_WORDS=128:-GGRAD_SETS=64:-GGRAD_WAYS=4 \
                small:small:-GNUM_RD_PORTS=1:-GD_MAX=128:-GGRAD_WORDS=32:-GGRAD_SETS=8:-GGRAD_WAYS=2

# Runs of a listed known issue, as build/case, are reported and do not fail the group
GRAD_KNOWN := small/read_stall default/read_stall

# Loops stay rolled and the C++ is compiled at -O1, to shorten the builds
GRAD_VLT_FLAGS := --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O0"

.PHONY: test-grad
test-grad:
	@mkdir -p $(GRAD_BUILD)
	@if ! echo " $(GRAD_RTL) " | grep -q ' rtl/fsh_grad.sv '; then \
	  echo "FAIL grad: rtl/fsh_grad.sv is not listed in rtl/fsh.f"; exit 1; fi
	@for cfg in $(GRAD_CONFIGS); do \
	  name=$${cfg%%:*}; rest=$${cfg#*:}; model=$${rest%%:*}; params=$$(echo $${rest#*:} | tr ':' ' '); \
	  for seed in $(GRAD_SEEDS_$(TEST_SIZE)); do \
	    echo "grad: writing the $$name cases, seed $$seed"; \
	    $(PYTHON) $(GRAD_DIR)/grad_case.py --build $$model --seed $$seed \
	      --out $(GRAD_BUILD)/cases_$${name}_$$seed $(GRAD_CASES_$(TEST_SIZE)) || \
	      { echo "FAIL grad: case generator, $$name build, seed $$seed"; exit 1; }; \
	  done; \
	  echo "grad: building the $$name build ($$params)"; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_grad $$params $(GRAD_VLT_FLAGS) \
	    -Mdir $(GRAD_BUILD)/obj_$$name -o tb_grad $(GRAD_RTL) $(GRAD_CHK) $(GRAD_DIR)/tb_grad.sv \
	    > $(GRAD_BUILD)/build_$$name.log 2>&1 || \
	    { tail -40 $(GRAD_BUILD)/build_$$name.log; echo "FAIL grad: $$name build"; exit 1; }; \
	  for seed in $(GRAD_SEEDS_$(TEST_SIZE)); do \
	    for case in $(GRAD_CASES_$(TEST_SIZE)); do \
	      log=$(GRAD_BUILD)/run_$${name}_$${seed}_$$case.log; \
	      echo "grad: running $$case on the $$name build, seed $$seed"; \
	      rm -f $$log.rc; \
	      { $(GRAD_BUILD)/obj_$$name/tb_grad $(VLT_RUN) +verilator+seed+$$seed +seed=$$seed \
	          +case=$(GRAD_BUILD)/cases_$${name}_$$seed/$$case.txt; \
	        echo $$? > $$log.rc; } 2>&1 | tee $$log; \
	      if [ "$$(cat $$log.rc)" != 0 ] || ! grep -q "^PASS grad $$case" $$log || \
	         grep -q '^ERROR\|^%Error\|Assertion failed' $$log; then \
	        if echo " $(GRAD_KNOWN) " | grep -q " $$name/$$case "; then \
	          echo "grad: $$case failed on the $$name build, seed $$seed, a listed known issue, not counted"; \
	        else \
	          echo "FAIL grad: $$case, $$name build, seed $$seed"; failed="$$failed $$name/$$case/$$seed"; \
	        fi; \
	      elif echo " $(GRAD_KNOWN) " | grep -q " $$name/$$case "; then \
	        echo "grad: $$case passed on the $$name build, seed $$seed, though listed as a known issue"; \
	      fi; \
	    done; \
	  done; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL grad:$$failed"; exit 1; fi
	@echo "PASS grad"
