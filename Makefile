# Feshie-EMB build and test

BUILD     ?= build
PYTHON    ?= $(if $(wildcard $(BUILD)/venv/bin/python),$(CURDIR)/$(BUILD)/venv/bin/python,python3)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

VLT_FLAGS := --binary --timing --assert -j 0 -O2 \
             --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR -Werror-USERFATAL
VLT_RUN   := +verilator+rand+reset+2

TESTS :=

.PHONY: all lint test elab mutants clean
all: lint test elab

include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))
-include model/model.mk
include dv/formal/formal.mk

# Tests listed in KNOWN_FAIL still run; their failure is reported, not fatal
KNOWN_FAIL :=

TEST_JOBS ?= 4

test:
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/*.result
	@echo "test: running $(words $(TESTS)) test groups, $(TEST_JOBS) at a time"
	@printf '%s\n' $(TESTS) | xargs -P $(TEST_JOBS) -I{} sh -c \
	  'if $(MAKE) --no-print-directory test-{} > $(BUILD)/logs/{}.log 2>&1; \
	   then echo pass > $(BUILD)/logs/{}.result; echo "test-{}: PASS"; \
	   else echo fail > $(BUILD)/logs/{}.result; echo "test-{}: FAIL"; fi'
	@failed=""; \
	for t in $(TESTS); do \
	  if [ "$$(cat $(BUILD)/logs/$$t.result 2>/dev/null)" != pass ]; then \
	    if echo " $(KNOWN_FAIL) " | grep -q " $$t "; then \
	      echo "test-$$t failed, a listed known issue, not counted"; \
	    else \
	      echo "=== test-$$t log tail"; tail -n 40 $(BUILD)/logs/$$t.log; \
	      failed="$$failed $$t"; \
	    fi; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "test: FAILED:$$failed"; exit 1; fi; \
	echo "test: all test groups passed"

# Shipped builds: the default and the small test build
BUILD_default :=
BUILD_small   := -GARRAY_N=8 -GNUM_RD_PORTS=1 -GD_MAX=64 -GF_MAX=16
LINT_BUILDS   := default small
RTL_FILES     := $(shell cat rtl/fsh.f)

lint: $(addprefix lint-,$(LINT_BUILDS))

lint-%: $(RTL_FILES) rtl/lint.vlt
	@echo "lint: verilator -Wall, $* build"
	$(VERILATOR) --lint-only -Wall --top-module fsh_top $(BUILD_$*) rtl/lint.vlt -f rtl/fsh.f
	@echo "lint: slang, $* build"
	$(SLANG) --top fsh_top $(BUILD_$*) -f rtl/fsh.f

elab: $(RTL_FILES) syn/elab.ys
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang and structural checks"
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: PASS"

# Mutants join as each unit's own tests pass; the table names the test per row
MUTANT_TESTS := cmd idx rob pool spad ia flat ow

mutants:
	@PYTHON=$(PYTHON) BUILD=$(BUILD) dv/mutants/run.sh $(MUTANT_TESTS)

clean:
	rm -rf $(BUILD)
