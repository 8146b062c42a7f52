# Dequantizer and pooling unit

TESTS += pool

POOL_DIR   := dv/unit/pool
POOL_BUILD := $(BUILD)/pool
POOL_SEEDS := 1 2
POOL_RTL   := rtl/fsh_pkg.sv rtl/fsh_lzc.sv rtl/fsh_fp32_add.sv rtl/fsh_fp32_round.sv rtl/fsh_fp32_mul_core.sv \
              rtl/fsh_fp32_mul.sv rtl/fsh_fp32_u8_mul.sv \
              rtl/fsh_fp16_to_fp32.sv rtl/fsh_bf16_to_fp32.sv rtl/fsh_fp8_to_fp32.sv \
              rtl/fsh_fp32_to_bf16.sv \
              rtl/fsh_deq.sv rtl/fsh_pool.sv
POOL_CHK   := dv/chk/fsh_deq_chk.sv dv/chk/fsh_pool_chk.sv
POOL_TB    := $(POOL_DIR)/tb_pool.sv

# Loops stay rolled and the C++ is compiled at -O1, not -O2, to shorten the builds
POOL_VLT_FLAGS := $(POOL_DIR)/pool.vlt --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O0"

# The reduced lane build that layout uses, run on the first seed only. Each build
# runs as soon as it is built, so a mutant run stops before the second build.
POOL_REDUCED_LANES := 2
POOL_REDUCED_SEEDS := 1

.PHONY: test-pool
test-pool:
	@mkdir -p $(POOL_BUILD)
	@for seed in $(POOL_SEEDS); do \
	  echo "pool: writing reference vectors for seed $$seed"; \
	  $(PYTHON) $(POOL_DIR)/pool_ref.py --seed $$seed --out $(POOL_BUILD)/vectors_$$seed.txt || \
	    { echo "FAIL pool: reference model, seed $$seed"; exit 1; }; \
	done
	@for build in full reduced; do \
	  if [ $$build = full ]; then params=""; seeds="$(POOL_SEEDS)"; log=build.log; \
	    echo "pool: building"; \
	  else params="-GLANES=$(POOL_REDUCED_LANES)"; seeds="$(POOL_REDUCED_SEEDS)"; log=build_reduced.log; \
	    echo "pool: building at LANES $(POOL_REDUCED_LANES)"; fi; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_pool $$params $(POOL_VLT_FLAGS) \
	    -Mdir $(POOL_BUILD)/obj_$$build -o tb_pool $(POOL_RTL) $(POOL_CHK) $(POOL_TB) \
	    > $(POOL_BUILD)/$$log 2>&1 || \
	    { cat $(POOL_BUILD)/$$log; echo "FAIL pool: $$build build"; exit 1; }; \
	  for seed in $$seeds; do \
	    echo "pool: running seed $$seed, $$build build"; \
	    { $(POOL_BUILD)/obj_$$build/tb_pool $(VLT_RUN) +verilator+seed+$$seed \
	        +vectors=$(POOL_BUILD)/vectors_$$seed.txt; \
	      echo $$? > $(POOL_BUILD)/run_$${build}_$$seed.rc; } 2>&1 | tee $(POOL_BUILD)/run_$${build}_$$seed.log; \
	    if [ "$$(cat $(POOL_BUILD)/run_$${build}_$$seed.rc)" != 0 ] || \
	       ! grep -q '^PASS pool' $(POOL_BUILD)/run_$${build}_$$seed.log || \
	       grep -q '^ERROR\|^%Error\|Assertion failed' $(POOL_BUILD)/run_$${build}_$$seed.log; then \
	      echo "FAIL pool: seed $$seed, $$build build"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS pool"
