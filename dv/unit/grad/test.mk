# Gradient flush engine with a behavioural collect side, read memory and output writer

TESTS += grad-flush

GRAD_FLUSH_DIR   := dv/unit/grad
GRAD_FLUSH_BUILD := $(BUILD)/grad_flush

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
	@mkdir -p $(GRAD_FLUSH_BUILD)
	@for f in rtl/fsh_grad_flush.sv rtl/fsh_grad_sum.sv rtl/fsh_grad_land.sv rtl/fsh_grad_wtab.sv; do \
	  if ! echo " $(GRAD_FLUSH_RTL) " | grep -q " $$f "; then \
	    echo "FAIL grad-flush: $$f is not listed in rtl/fsh.f"; exit 1; fi; done
	@for cfg in $(GRAD_FLUSH_CONFIGS); do \
	  name=$${cfg%%:*}; params=$$(echo $${cfg#*:} | tr ':' '\n' | grep '^-G' | tr '\n' ' '); \
	  seeds=$$(echo $${cfg#*:} | tr ':' '\n' | grep -v '^-G' | tr '\n' ' '); \
	  echo "grad-flush: building the $$name build ($$params)"; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_grad_flush $$params \
	    -MAKEFLAGS "OPT_FAST=-O0 OPT_GLOBAL=-O0" \
	    -Mdir $(GRAD_FLUSH_BUILD)/obj_flush_$$name -o tb_grad_flush $(GRAD_FLUSH_RTL) $(GRAD_FLUSH_CHK) \
	    $(GRAD_FLUSH_DIR)/tb_grad_flush.sv $(CURDIR)/$(GRAD_FLUSH_DIR)/grad_fp32.c \
	    > $(GRAD_FLUSH_BUILD)/build_flush_$$name.log 2>&1 || \
	    { tail -40 $(GRAD_FLUSH_BUILD)/build_flush_$$name.log; echo "FAIL grad-flush: $$name build"; exit 1; }; \
	  for seed in $$seeds; do \
	    log=$(GRAD_FLUSH_BUILD)/run_flush_$${name}_$$seed.log; \
	    echo "grad-flush: running the $$name build, seed $$seed"; \
	    rm -f $$log.rc; \
	    { $(GRAD_FLUSH_BUILD)/obj_flush_$$name/tb_grad_flush $(VLT_RUN) +verilator+seed+$$seed; \
	      echo $$? > $$log.rc; } 2>&1 | tee $$log; \
	    if [ "$$(cat $$log.rc)" != 0 ] || ! grep -q '^PASS grad_flush' $$log || \
	       grep -q '^ERROR\|^%Error\|Assertion failed' $$log; then \
	      echo "FAIL grad-flush: $$name build, seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS grad-flush"

# Gradient unit, both sides, with a behavioural index fetch, read memory and output writer

TESTS += grad-unit

GRAD_UNIT_BUILD := $(BUILD)/grad_unit
GRAD_UNIT_RTL = $(filter rtl/fsh_pkg.sv rtl/fsh_secded_pkg.sv rtl/fsh_grad_pkg.sv \
                  rtl/fsh_grad_flush_pkg.sv rtl/fsh_secded_enc.sv rtl/fsh_secded_dec.sv \
                  rtl/fsh_fifo.sv rtl/fsh_skid.sv rtl/fsh_ram_1r1w.sv rtl/fsh_lzc.sv \
                  rtl/fsh_fp32_add.sv rtl/fsh_fp32_round.sv rtl/fsh_fp32_mul_core.sv \
                  rtl/fsh_fp32_mul.sv rtl/fsh_bf16_to_fp32.sv rtl/fsh_grad%,$(shell cat rtl/fsh.f))
GRAD_UNIT_CHK = dv/chk/fsh_fifo_chk.sv dv/chk/fsh_skid_chk.sv dv/chk/fsh_ram_1r1w_chk.sv \
                $(sort $(wildcard dv/chk/fsh_grad*_chk.sv))
# Build name, parameters, then seeds. The tiny build closes a group every few rows.
GRAD_UNIT_CONFIGS := tiny:-GGRAD_WORDS=16:-GGRAD_SETS=4:-GGRAD_WAYS=2:-GNUM_RD_PORTS=2:1:2 \
                     default:-GNUM_RD_PORTS=1:3

.PHONY: test-grad-unit
test-grad-unit:
	@mkdir -p $(GRAD_UNIT_BUILD)
	@if ! echo " $(GRAD_UNIT_RTL) " | grep -q ' rtl/fsh_grad.sv '; then \
	  echo "FAIL grad-unit: rtl/fsh_grad.sv is not listed in rtl/fsh.f"; exit 1; fi
	@for cfg in $(GRAD_UNIT_CONFIGS); do \
	  name=$${cfg%%:*}; params=$$(echo $${cfg#*:} | tr ':' '\n' | grep '^-G' | tr '\n' ' '); \
	  seeds=$$(echo $${cfg#*:} | tr ':' '\n' | grep -v '^-G' | tr '\n' ' '); \
	  echo "grad-unit: building the $$name build ($$params)"; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_grad_unit $$params \
	    --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O0" \
	    -Mdir $(GRAD_UNIT_BUILD)/obj_$$name -o tb_grad_unit $(GRAD_UNIT_RTL) $(GRAD_UNIT_CHK) \
	    $(GRAD_FLUSH_DIR)/tb_grad_unit.sv $(CURDIR)/$(GRAD_FLUSH_DIR)/grad_fp32.c \
	    > $(GRAD_UNIT_BUILD)/build_$$name.log 2>&1 || \
	    { tail -40 $(GRAD_UNIT_BUILD)/build_$$name.log; echo "FAIL grad-unit: $$name build"; exit 1; }; \
	  for seed in $$seeds; do \
	    log=$(GRAD_UNIT_BUILD)/run_$${name}_$$seed.log; \
	    echo "grad-unit: running the $$name build, seed $$seed"; \
	    rm -f $$log.rc; \
	    { $(GRAD_UNIT_BUILD)/obj_$$name/tb_grad_unit $(VLT_RUN) +verilator+seed+$$seed; \
	      echo $$? > $$log.rc; } 2>&1 | tee $$log; \
	    if [ "$$(cat $$log.rc)" != 0 ] || ! grep -q '^PASS grad$$' $$log || \
	       grep -q '^ERROR\|^%Error\|Assertion failed' $$log; then \
	      echo "FAIL grad-unit: $$name build, seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS grad-unit"

# Gradient collect side against a NumPy model of the groups

TESTS += grad-collect

GRAD_COLLECT_DIR    := dv/unit/grad
GRAD_COLLECT_BUILD  := $(BUILD)/grad_collect
GRAD_COLLECT_SEEDS  := 1 2
GRAD_COLLECT_RTL    := rtl/fsh_pkg.sv rtl/fsh_secded_pkg.sv rtl/fsh_grad_pkg.sv rtl/fsh_secded_enc.sv \
               rtl/fsh_secded_dec.sv rtl/fsh_fifo.sv rtl/fsh_skid.sv rtl/fsh_ram_1r1w.sv \
               rtl/fsh_lzc.sv rtl/fsh_fp32_add.sv rtl/fsh_fp32_round.sv rtl/fsh_fp32_mul_core.sv \
               rtl/fsh_fp32_mul.sv rtl/fsh_bf16_to_fp32.sv \
               rtl/fsh_grad_bag.sv rtl/fsh_grad_coef.sv rtl/fsh_grad_lookup.sv \
               rtl/fsh_grad_issue.sv rtl/fsh_grad_acc.sv rtl/fsh_grad_collect.sv
GRAD_COLLECT_CHK    := dv/chk/fsh_fifo_chk.sv dv/chk/fsh_skid_chk.sv dv/chk/fsh_ram_1r1w_chk.sv \
               dv/chk/fsh_grad_collect_chk.sv
GRAD_COLLECT_TB     := $(GRAD_COLLECT_DIR)/tb_grad_collect.sv

# Each line gives GRAD_WORDS, GRAD_SETS, GRAD_WAYS, NUM_RD_PORTS and D_MAX. The
# tiny build closes groups every few rows, the default build rarely, and the
# small build has one read port. The tiny build runs once more with the RAM
# wrappers on the ASAP7 macro models.
GRAD_COLLECT_BUILDS  := tiny tiny_macros small default
GRAD_COLLECT_tiny    := 16 4 2 2 256
GRAD_COLLECT_small   := 64 32 4 1 64
GRAD_COLLECT_default := 128 64 4 2 256
GRAD_MACROS  := +define+FSH_ASAP7_MACROS dv/macros/macros.vlt dv/macros/fakeram7_256x32.sv \
                dv/macros/fakeregfile_128x64.sv

# Loops stay rolled and the C++ is compiled at -O1, not -O2, to shorten the builds
GRAD_COLLECT_VLT_FLAGS := --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O0"

.PHONY: test-grad-collect
test-grad-collect:
	@mkdir -p $(GRAD_COLLECT_BUILD)
	@for build in $(GRAD_COLLECT_BUILDS); do \
	  extra=""; \
	  case $$build in \
	    tiny) set -- $(GRAD_COLLECT_tiny) ;; \
	    tiny_macros) set -- $(GRAD_COLLECT_tiny); extra="$(GRAD_MACROS)" ;; \
	    small) set -- $(GRAD_COLLECT_small) ;; \
	    default) set -- $(GRAD_COLLECT_default) ;; \
	    *) echo "FAIL grad-collect: unknown build $$build"; exit 1 ;; \
	  esac; \
	  params="-GGRAD_WORDS=$$1 -GGRAD_SETS=$$2 -GGRAD_WAYS=$$3 -GNUM_RD_PORTS=$$4 -GD_MAX=$$5"; \
	  for seed in $(GRAD_COLLECT_SEEDS); do \
	    echo "grad-collect: writing reference vectors for the $$build build, seed $$seed"; \
	    $(PYTHON) $(GRAD_COLLECT_DIR)/grad_ref.py --seed $$seed --words $$1 --sets $$2 --ways $$3 \
	      --ports $$4 --d-max $$5 --out $(GRAD_COLLECT_BUILD)/vectors_$${build}_$$seed.txt || \
	      { echo "FAIL grad-collect: reference model, $$build build, seed $$seed"; exit 1; }; \
	  done; \
	  echo "grad-collect: building the $$build build"; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_grad_collect $$params \
	    $(GRAD_COLLECT_VLT_FLAGS) $$extra -Mdir $(GRAD_COLLECT_BUILD)/obj_$$build -o tb_grad_collect \
	    $(GRAD_COLLECT_RTL) $(GRAD_COLLECT_CHK) $(GRAD_COLLECT_TB) > $(GRAD_COLLECT_BUILD)/build_$$build.log 2>&1 || \
	    { cat $(GRAD_COLLECT_BUILD)/build_$$build.log; echo "FAIL grad-collect: $$build build"; exit 1; }; \
	  for seed in $(GRAD_COLLECT_SEEDS); do \
	    echo "grad-collect: running the $$build build, seed $$seed"; \
	    { $(GRAD_COLLECT_BUILD)/obj_$$build/tb_grad_collect $(VLT_RUN) +verilator+seed+$$seed \
	        +vectors=$(GRAD_COLLECT_BUILD)/vectors_$${build}_$$seed.txt; \
	      echo $$? > $(GRAD_COLLECT_BUILD)/run_$${build}_$$seed.rc; } 2>&1 | \
	      tee $(GRAD_COLLECT_BUILD)/run_$${build}_$$seed.log; \
	    if [ "$$(cat $(GRAD_COLLECT_BUILD)/run_$${build}_$$seed.rc)" != 0 ] || \
	       ! grep -q '^PASS grad_collect' $(GRAD_COLLECT_BUILD)/run_$${build}_$$seed.log || \
	       grep -q '^ERROR\|^%Error\|Assertion failed' $(GRAD_COLLECT_BUILD)/run_$${build}_$$seed.log; then \
	      echo "FAIL grad-collect: $$build build, seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS grad-collect"

# Whole gradient unit against the reference model

TESTS += grad

GRAD_DIR        := dv/unit/grad
GRAD_BUILD      := $(BUILD)/grad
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
GRAD_KNOWN :=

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
