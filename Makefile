# Feshie-EMB build and test

BUILD     ?= build
PYTHON    ?= $(if $(wildcard $(BUILD)/venv/bin/python),$(CURDIR)/$(BUILD)/venv/bin/python,python3)
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Verilator build threads for each testbench
VLT_JOBS  ?= 2

# Compile the run-once code (constructors, initial blocks, coverage point
# tables) without optimization. At -Os or -O1 it takes most of the compile
# time of a large testbench, and over half an hour for an instrumented tb_top.
# Keep every module out of line, so that the 64 dequantizer lanes, the pooling
# lanes and the array's PEs share one copy of their C++ each. Inlined, the
# dequantizer and pooling testbenches took about eight times the compile time.
VLT_FLAGS := --binary --timing --assert -j $(VLT_JOBS) -O2 -MAKEFLAGS "OPT_SLOW=-O0" -fno-inline \
             --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR -Werror-USERFATAL

# STOP_ON_ERROR=1 ends a unit test run at its first failing check, as the mutant runs need
STOP_ON_ERROR ?= 0
VLT_RUN   := +verilator+rand+reset+2 $(if $(filter 1,$(STOP_ON_ERROR)),+stop_on_error)

# CI runs the ci share of the sized tests, and TEST_SIZE=full (make test-full) their full size
TEST_SIZE ?= ci
ifeq ($(filter ci full,$(TEST_SIZE)),)
$(error TEST_SIZE must be ci or full, not $(TEST_SIZE))
endif

TESTS :=

.PHONY: all lint test elab mutants clean
all: lint test elab

include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))
-include model/model.mk
include dv/formal/formal.mk
-include dv/cov/cov.mk
-include syn/syn.mk
-include syn/pnr.mk

# Tests listed in KNOWN_FAIL still run; their failure is reported, not fatal
KNOWN_FAIL :=

TEST_JOBS ?= 4

# Start test-top first, because it builds the tb_top that test-top-directed and the
# measurements share. Start those late, so they do not hold a slot while they wait
# for the build.
TEST_EARLY := top cmd idx rob
TEST_LATE  := top-directed measure measure-hot
TEST_ORDER  = $(filter $(TEST_EARLY),$(TESTS)) $(filter $(TEST_LATE),$(TESTS)) \
              $(filter-out $(TEST_EARLY) $(TEST_LATE),$(TESTS))

test:
	@mkdir -p $(BUILD)/logs && rm -f $(BUILD)/logs/*.result
	@echo "test: running $(words $(TESTS)) test groups, $(TEST_JOBS) at a time"
	@printf '%s\n' $(TEST_ORDER) | xargs -P $(TEST_JOBS) -I{} sh -c \
	  'if /usr/bin/time -o $(BUILD)/logs/{}.time -f "%e %U %S" \
	      $(MAKE) --no-print-directory test-{} > $(BUILD)/logs/{}.log 2>&1; \
	   then result=pass; else result=fail; fi; \
	   echo $$result > $(BUILD)/logs/{}.result; \
	   times=$$(tail -n 1 $(BUILD)/logs/{}.time | awk "{ printf \"%.0f s wall, %.0f s CPU\", \$$1, \$$2 + \$$3 }"); \
	   echo "test-{}: $$(echo $$result | tr a-z A-Z), $$times"'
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

# Every test group with the sized tests at their full size, outside CI
.PHONY: test-full
test-full:
	@$(MAKE) --no-print-directory test TEST_SIZE=full

# Tested builds: the default, the small build and the mid build between them
BUILD_default :=
BUILD_small   := -GARRAY_N=8 -GNUM_RD_PORTS=1 -GD_MAX=64 -GF_MAX=16 -GHOT_SETS=128 -GHOT_BEATS=512 \
                 -GGRAD_WORDS=64 -GGRAD_SETS=32 -GGRAD_WAYS=4
BUILD_mid     := -GARRAY_N=8 -GNUM_RD_PORTS=2 -GIDS_PER_PORT=16 -GD_MAX=128 -GF_MAX=40 \
                 -GHOT_SETS=64 -GHOT_WAYS=2 -GHOT_BEATS=256 -GGRAD_WORDS=32 -GGRAD_SETS=8 -GGRAD_WAYS=2
LINT_BUILDS   := default small mid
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
MUTANT_TESTS := cmd idx rob pool spad ia flat ow hot top-case
MUTANT_JOBS  ?= 2

mutants:
	@PYTHON=$(PYTHON) BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_TESTS)

clean:
	rm -rf $(BUILD)
