# ASAP7 RAM macro mapping: wrapper tests at the design's sizes, lint and the top level on macros

TESTS += macros top-macros

MACROS_DIR    := dv/macros
MACROS_BUILD  := $(BUILD)/macros
MACROS_SEEDS  := 1 2
MACROS_NAMES  := fakeram7_256x32 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64
MACROS_MODELS := $(addprefix $(MACROS_DIR)/,$(addsuffix .sv,$(MACROS_NAMES)))
MACROS_DEFINE := +define+FSH_ASAP7_MACROS
MACROS_RTL    := rtl/fsh_ram_sp.sv rtl/fsh_ram_1r1w.sv
MACROS_CHK    := dv/chk/fsh_ram_sp_chk.sv dv/chk/fsh_ram_1r1w_chk.sv
MACROS_TB     := dv/unit/prims/tb_ram.sv $(MACROS_DIR)/tb_macros.sv
MACROS_KINDS  := flops asap7
MACROS_FLAGS_flops :=
MACROS_FLAGS_asap7 := $(MACROS_DEFINE) $(MACROS_MODELS)

# Loops stay rolled and the C++ is compiled at -O1, not -O2, to shorten the builds
MACROS_VLT_FLAGS := $(MACROS_DIR)/macros.vlt --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O0"

.PHONY: test-macros
test-macros:
	@mkdir -p $(addprefix $(MACROS_BUILD)/,$(MACROS_KINDS))
	@$(foreach b,$(LINT_BUILDS), \
	  echo "macros: verilator -Wall with the macros, $(b) build"; \
	  $(VERILATOR) --lint-only -Wall --top-module fsh_top $(BUILD_$(b)) $(MACROS_DEFINE) \
	    rtl/lint.vlt -f rtl/fsh.f $(MACROS_MODELS) > $(MACROS_BUILD)/lint_$(b).log 2>&1 || \
	    { cat $(MACROS_BUILD)/lint_$(b).log; echo "FAIL macros: verilator lint, $(b) build"; exit 1; }; \
	  echo "macros: slang with the macros, $(b) build"; \
	  $(SLANG) --top fsh_top $(BUILD_$(b)) -D FSH_ASAP7_MACROS -f rtl/fsh.f $(MACROS_MODELS) \
	    > $(MACROS_BUILD)/slang_$(b).log 2>&1 || \
	    { cat $(MACROS_BUILD)/slang_$(b).log; echo "FAIL macros: slang, $(b) build"; exit 1; };) true
	@for kind in $(MACROS_KINDS); do \
	  echo "macros: building tb_macros, $$kind"; \
	  $(VERILATOR) $(VLT_FLAGS) $(MACROS_VLT_FLAGS) --timescale 1ns/1ps --top-module tb_macros \
	    $$(if [ $$kind = asap7 ]; then echo "$(MACROS_FLAGS_asap7)"; fi) \
	    -Mdir $(MACROS_BUILD)/$$kind/obj -o tb_macros $(MACROS_RTL) $(MACROS_CHK) $(MACROS_TB) \
	    > $(MACROS_BUILD)/$$kind/build.log 2>&1 || \
	    { cat $(MACROS_BUILD)/$$kind/build.log; echo "FAIL macros: build, $$kind"; exit 1; }; \
	done
	@echo "macros: checking that the asap7 build instantiates every macro"
	@$(VERILATOR) --json-only --json-only-output $(MACROS_BUILD)/asap7/tb_macros.json --timing \
	  --top-module tb_macros $(MACROS_FLAGS_asap7) $(MACROS_RTL) $(MACROS_CHK) $(MACROS_TB) \
	  > $(MACROS_BUILD)/asap7/json.log 2>&1 || \
	  { cat $(MACROS_BUILD)/asap7/json.log; echo "FAIL macros: elaboration"; exit 1; }
	@for macro in $(MACROS_NAMES); do \
	  grep -q "\"modName\":\"$$macro\"" $(MACROS_BUILD)/asap7/tb_macros.json || \
	    { echo "FAIL macros: no $$macro in the asap7 build"; exit 1; }; \
	done
	@for kind in $(MACROS_KINDS); do \
	  for seed in $(MACROS_SEEDS); do \
	    echo "macros: running $$kind, seed $$seed"; \
	    rm -f $(MACROS_BUILD)/$$kind/run_$$seed.rc; \
	    { $(MACROS_BUILD)/$$kind/obj/tb_macros $(VLT_RUN) +verilator+seed+$$seed; \
	      echo $$? > $(MACROS_BUILD)/$$kind/run_$$seed.rc; } 2>&1 | tee $(MACROS_BUILD)/$$kind/run_$$seed.log; \
	    if [ "$$(cat $(MACROS_BUILD)/$$kind/run_$$seed.rc)" != 0 ] || \
	       ! grep -q '^PASS macros' $(MACROS_BUILD)/$$kind/run_$$seed.log; then \
	      echo "FAIL macros: $$kind, seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS macros"

# Top level on the macro models: the first job and one random job, default build
TOP_MACROS_BUILD := $(BUILD)/top-macros/default
TOP_MACROS_SEED  := 1

.PHONY: test-top-macros
test-top-macros:
	@mkdir -p $(TOP_MACROS_BUILD)
	@echo "top-macros: building tb_top with the macros, default build"
	@$(call top_verilate,$(TOP_MACROS_BUILD),default,$(MACROS_FLAGS_asap7))
	@if [ "$$(cat $(TOP_MACROS_BUILD)/build.rc)" != 0 ]; then \
	  tail -n 30 $(TOP_MACROS_BUILD)/build.log; echo "FAIL top-macros: build"; exit 1; fi
	@echo "top-macros: running first_fp32_f2"
	@$(call top_run_case,$(TOP_MACROS_BUILD)/first_fp32_f2,$(TOP_MACROS_BUILD),first_fp32_f2,top-macros: first_fp32_f2)
	@dir=$(TOP_MACROS_BUILD)/random_$(TOP_MACROS_SEED); rm -rf $$dir; mkdir -p $$dir; \
	echo "top-macros: random_$(TOP_MACROS_SEED): generating"; \
	$(PYTHON) dv/model/fsh_gen.py --random $(TOP_MACROS_SEED) --build default --out $$dir \
	  > $$dir/gen.log 2>&1 || { cat $$dir/gen.log; echo "FAIL top-macros: generator"; exit 1; }; \
	cat $$dir/gen.log; \
	echo "top-macros: random_$(TOP_MACROS_SEED): running seed $(TOP_MACROS_SEED)"; \
	{ timeout $(TOP_TIMEOUT) $(TOP_MACROS_BUILD)/obj/tb_top $(VLT_RUN) +verilator+seed+$(TOP_MACROS_SEED) \
	    +case=$$dir; echo $$? > $$dir/run.rc; } 2>&1 | tee $$dir/run.log; \
	if [ "$$(cat $$dir/run.rc)" != 0 ] || ! grep -q '^PASS top' $$dir/run.log; then \
	  echo "FAIL top-macros: random_$(TOP_MACROS_SEED) (exit $$(cat $$dir/run.rc))"; exit 1; fi
	@grep -q '^PASS' $(TOP_MACROS_BUILD)/first_fp32_f2/result || \
	  { echo "FAIL top-macros: first_fp32_f2"; exit 1; }
	@echo "PASS top-macros"
