# Interaction array at three sizes against a NumPy reference

TESTS += ia

IA_DIR   := dv/unit/ia
IA_BUILD := $(BUILD)/ia
IA_SEED  := 1
IA_RTL   := rtl/fsh_pkg.sv rtl/fsh_fifo.sv rtl/fsh_lzc.sv rtl/fsh_fp32_round.sv rtl/fsh_fp32_mul_core.sv \
            rtl/fsh_bf16_mul.sv rtl/fsh_fp32_add.sv \
            rtl/fsh_ia_seq.sv rtl/fsh_ia_feed.sv rtl/fsh_ia_pe.sv rtl/fsh_ia_comb.sv \
            rtl/fsh_ia_out.sv rtl/fsh_ia.sv
IA_CHK   := dv/chk/fsh_fifo_chk.sv dv/chk/fsh_ia_chk.sv
IA_TB    := dv/spec/fsh_spec_pkg.sv dv/spec/fsh_spec_k_check.sv $(IA_DIR)/tb_ia.sv

# The C++ of the array is large and the runs are short, so it is compiled
# without optimization
IA_VLT_FLAGS := $(IA_DIR)/ia.vlt -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Builds: ARRAY_N D_MAX F_MAX, dimensions (every F at the first), vector options
IA_BUILDS    := n16 n8 n2
IA_n16_PARAM := 16 256 64
IA_n16_VEC   := --dims 16 64 256 --extra 4
IA_n8_PARAM  := 8 64 16
IA_n8_VEC    := --dims 16 32 48 64 --sweep --extra 12
IA_n2_PARAM  := 2 16 6
IA_n2_VEC    := --dims 16 --extra 24

.PHONY: test-ia
test-ia:
	@for build in $(IA_BUILDS); do mkdir -p $(IA_BUILD)/$$build; done
	@$(foreach b,$(IA_BUILDS),set -- $(IA_$(b)_PARAM); \
	  echo "ia: $(b), writing vectors for N=$$1, D_MAX=$$2, F_MAX=$$3"; \
	  $(PYTHON) $(IA_DIR)/ia_vectors.py --n $$1 --d-max $$2 --f-max $$3 $(IA_$(b)_VEC) \
	    --seed $(IA_SEED) --out $(IA_BUILD)/$(b)/vectors.txt || \
	    { echo "FAIL ia: $(b) reference model"; exit 1; };)
	@echo "ia: building $(IA_BUILDS) in parallel"
	@$(foreach b,$(IA_BUILDS),set -- $(IA_$(b)_PARAM); \
	  { $(VERILATOR) $(VLT_FLAGS) $(IA_VLT_FLAGS) --timescale 1ns/1ps --top-module tb_ia \
	      -GARRAY_N=$$1 -GD_MAX=$$2 -GF_MAX=$$3 -Mdir $(IA_BUILD)/$(b)/obj -o tb_ia \
	      $(IA_RTL) $(IA_CHK) $(IA_TB) > $(IA_BUILD)/$(b)/build.log 2>&1; \
	    echo $$? > $(IA_BUILD)/$(b)/build.rc; } & ) wait
	@for build in $(IA_BUILDS); do \
	  if [ "$$(cat $(IA_BUILD)/$$build/build.rc)" != 0 ]; then \
	    cat $(IA_BUILD)/$$build/build.log; echo "FAIL ia: $$build build"; exit 1; \
	  fi; \
	done
	@for build in $(IA_BUILDS); do \
	  echo "ia: $$build, running seed $(IA_SEED)"; \
	  { $(IA_BUILD)/$$build/obj/tb_ia $(VLT_RUN) +verilator+seed+$(IA_SEED) \
	      +vectors=$(IA_BUILD)/$$build/vectors.txt; \
	    echo $$? > $(IA_BUILD)/$$build/run.rc; } 2>&1 | tee $(IA_BUILD)/$$build/run.log; \
	  if [ "$$(cat $(IA_BUILD)/$$build/run.rc)" != 0 ] || \
	     ! grep -q '^PASS ia' $(IA_BUILD)/$$build/run.log; then \
	    echo "FAIL ia: $$build"; exit 1; \
	  fi; \
	done
	@echo "PASS ia"
