# Dequantizer against NumPy

TESTS += deq

DEQ_DIR      := dv/unit/deq
DEQ_BUILD    := $(BUILD)/deq
DEQ_GEN_SEED := 7
DEQ_SIM_SEED := 11
DEQ_RTL      := rtl/fsh_pkg.sv rtl/fsh_lzc.sv rtl/fsh_fp32_add.sv rtl/fsh_fp32_round.sv rtl/fsh_fp32_mul_core.sv \
                rtl/fsh_fp32_mul.sv rtl/fsh_fp32_u8_mul.sv rtl/fsh_fp16_to_fp32.sv rtl/fsh_bf16_to_fp32.sv rtl/fsh_fp8_to_fp32.sv \
                rtl/fsh_deq.sv
DEQ_CHK      := dv/chk/fsh_deq_chk.sv
DEQ_TB       := $(DEQ_DIR)/tb_deq.sv
DEQ_VECTORS  := $(DEQ_BUILD)/vectors.bin
DEQ_FP8      := $(DEQ_BUILD)/fp8_codes.bin

# The ci share has a tenth of the INT8 and INT4 rows of the full size and
# resets after 5,000 rows. Both sizes put every code on every lane.
DEQ_ROWS_ci   := --int8-rows 20000 --int4-rows 2000
DEQ_ROWS_full :=
DEQ_RESET_ci  := +reset_row=5000
DEQ_RESET_full :=

.PHONY: test-deq
test-deq:
	@mkdir -p $(DEQ_BUILD)
	@echo "deq: writing vectors, seed $(DEQ_GEN_SEED), $(TEST_SIZE) size"
	@$(PYTHON) $(DEQ_DIR)/deq_vectors.py --seed $(DEQ_GEN_SEED) $(DEQ_ROWS_$(TEST_SIZE)) --out $(DEQ_VECTORS) || \
	  { echo "FAIL deq: vectors"; exit 1; }
	@echo "deq: building"
	@$(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_deq \
	  -Mdir $(DEQ_BUILD)/obj -o tb_deq $(DEQ_RTL) $(DEQ_CHK) $(DEQ_TB) \
	  > $(DEQ_BUILD)/build.log 2>&1 || \
	  { cat $(DEQ_BUILD)/build.log; echo "FAIL deq: build"; exit 1; }
	@echo "deq: writing FP8 code vectors, seed $(DEQ_GEN_SEED)"
	@$(PYTHON) $(DEQ_DIR)/deq_vectors.py --fp8-codes --seed $(DEQ_GEN_SEED) --out $(DEQ_FP8) || \
	  { echo "FAIL deq: FP8 code vectors"; exit 1; }
	@echo "deq: running FP8 codes, seed $(DEQ_SIM_SEED)"
	@{ $(DEQ_BUILD)/obj/tb_deq $(VLT_RUN) +verilator+seed+$(DEQ_SIM_SEED) +vectors=$(DEQ_FP8) +fp8_codes; \
	   echo $$? > $(DEQ_BUILD)/run_fp8.rc; } 2>&1 | tee $(DEQ_BUILD)/run_fp8.log
	@if [ "$$(cat $(DEQ_BUILD)/run_fp8.rc)" != 0 ] || ! grep -q '^PASS deq' $(DEQ_BUILD)/run_fp8.log || \
	    grep -q '^ERROR\|^%Error\|Assertion failed' $(DEQ_BUILD)/run_fp8.log; then \
	  echo "FAIL deq: FP8 codes"; exit 1; \
	fi
	@echo "deq: running, seed $(DEQ_SIM_SEED)"
	@{ $(DEQ_BUILD)/obj/tb_deq $(VLT_RUN) +verilator+seed+$(DEQ_SIM_SEED) +vectors=$(DEQ_VECTORS) \
	     $(DEQ_RESET_$(TEST_SIZE)); \
	   echo $$? > $(DEQ_BUILD)/run.rc; } 2>&1 | tee $(DEQ_BUILD)/run.log
	@if [ "$$(cat $(DEQ_BUILD)/run.rc)" != 0 ] || ! grep -q '^PASS deq' $(DEQ_BUILD)/run.log || \
	    grep -q '^ERROR\|^%Error\|Assertion failed' $(DEQ_BUILD)/run.log; then \
	  echo "FAIL deq"; exit 1; \
	fi
	@rm -f $(DEQ_VECTORS) $(DEQ_FP8)
	@echo "PASS deq"
