# Top-level tests: a directed FP32 job, then seeded random sum jobs on the default and small builds

TESTS += top

TOP_DIR        := dv/top
TOP_BUILD      := $(BUILD)/top
TOP_BUILDS     := default small
TOP_SEEDS      := 1 2 3
TOP_RESET_SEED := 2
TOP_TIMEOUT    := 600
TOP_FILELIST   ?= rtl/fsh.f
TOP_RTL        := $(shell cat $(TOP_FILELIST) 2>/dev/null)
TOP_AXI_CHK    := dv/chk/fsh_axi_rd_chk.sv dv/chk/fsh_axi_wr_chk.sv dv/chk/fsh_axil_chk.sv
TOP_UNIT_CHK   := $(foreach c,$(wildcard dv/chk/fsh_*_chk.sv),\
                    $(if $(filter rtl/$(notdir $(c:_chk.sv=.sv)),$(TOP_RTL)),$(c)))
TOP_TB         := $(TOP_DIR)/tb_top_pkg.sv $(TOP_DIR)/tb_axi_rd_mem.sv $(TOP_DIR)/tb_axi_wr_mem.sv \
                  $(TOP_DIR)/tb_ia_latency_mon.sv $(TOP_DIR)/tb_top.sv
TOP_PARAMS_default :=
TOP_PARAMS_small   := -GARRAY_N=8 -GNUM_RD_PORTS=1 -GD_MAX=64 -GF_MAX=16

# The latency monitor reads internal nets, so it is built only once the RTL has them
TOP_IA_LATENCY ?= 0
TOP_DEFINES    := $(if $(filter 1,$(TOP_IA_LATENCY)),+define+FSH_IA_LATENCY_MON)

.PHONY: test-top
test-top:
	@mkdir -p $(addprefix $(TOP_BUILD)/,$(TOP_BUILDS))
	@for build in $(TOP_BUILDS); do \
	  echo "top: building tb_top, $$build build"; \
	  if [ $$build = small ]; then params="$(TOP_PARAMS_small)"; else params="$(TOP_PARAMS_default)"; fi; \
	  { $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_top $$params $(TOP_DEFINES) \
	      -Mdir $(TOP_BUILD)/$$build/obj -o tb_top -f $(TOP_FILELIST) $(TOP_AXI_CHK) $(TOP_UNIT_CHK) $(TOP_TB) \
	      > $(TOP_BUILD)/$$build/build.log 2>&1; echo $$? > $(TOP_BUILD)/$$build/build.rc; } & \
	done; wait
	@failed=""; \
	for build in $(TOP_BUILDS); do \
	  if [ "$$(cat $(TOP_BUILD)/$$build/build.rc)" != 0 ]; then \
	    tail -n 30 $(TOP_BUILD)/$$build/build.log; \
	    echo "top: $$build build failed, see $(TOP_BUILD)/$$build/build.log"; \
	    failed="$$failed $$build/build"; continue; \
	  fi; \
	  for run in first_fp32_f2 $(addprefix random_,$(TOP_SEEDS)); do \
	    dir=$(TOP_BUILD)/$$build/$$run; seed=$${run#random_}; extra=""; \
	    if [ $$run = first_fp32_f2 ]; then \
	      seed=1; gen="--case dv/tests/cases/first_fp32_f2.json"; \
	    else \
	      gen="--random $$seed"; \
	      if [ $$seed = $(TOP_RESET_SEED) ]; then extra="+reset_mid"; fi; \
	    fi; \
	    echo "top: $$build build, $$run: generating"; \
	    if ! $(PYTHON) dv/model/fsh_gen.py $$gen --build $$build --out $$dir > $$dir.gen.log 2>&1; then \
	      cat $$dir.gen.log; echo "top: $$build build, $$run: generator failed"; \
	      failed="$$failed $$build/$$run"; continue; \
	    fi; \
	    cat $$dir.gen.log; \
	    echo "top: $$build build, $$run: running seed $$seed $$extra"; \
	    { timeout $(TOP_TIMEOUT) $(TOP_BUILD)/$$build/obj/tb_top $(VLT_RUN) +verilator+seed+$$seed \
	        +case=$$dir $$extra; echo $$? > $$dir/run.rc; } 2>&1 | tee $$dir/run.log; \
	    if [ "$$(cat $$dir/run.rc)" != 0 ] || ! grep -q '^PASS top' $$dir/run.log; then \
	      echo "top: $$build build, $$run: FAILED (exit $$(cat $$dir/run.rc)), see $$dir/run.log"; \
	      failed="$$failed $$build/$$run"; \
	    fi; \
	  done; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL top:$$failed"; exit 1; fi; \
	echo "PASS top"
