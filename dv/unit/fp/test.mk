# Floating-point primitives

TESTS += fp

FP_DIR        := dv/unit/fp
FP_BUILD      := $(BUILD)/fp
FP_GEN_SEED   := 51861
FP_SIM_SEED   := 3301
FP_RANDOM     := 200000
FP_STALL      := 25
FP_RTL        := rtl/fsh_pkg.sv \
                 rtl/fsh_lzc.sv \
                 rtl/fsh_fp32_add.sv \
                 rtl/fsh_fp32_round.sv \
                 rtl/fsh_fp32_mul_core.sv \
                 rtl/fsh_fp32_mul.sv \
                 rtl/fsh_bf16_mul.sv \
                 rtl/fsh_fp32_u8_mul.sv \
                 rtl/fsh_fp16_to_fp32.sv \
                 rtl/fsh_bf16_to_fp32.sv \
                 rtl/fsh_fp32_to_bf16.sv
FP_TB         := $(FP_DIR)/tb_fp_stream.sv $(FP_DIR)/tb_fp.sv
FP_SIM        := $(FP_BUILD)/obj/tb_fp
FP_STAMP      := $(FP_BUILD)/vectors.stamp

# Stop on the modules' stage-count checks, which VLT_FLAGS would leave as warnings.
FP_VLT_FLAGS  := -Werror-USERERROR -Werror-USERFATAL

.PHONY: test-fp

$(FP_STAMP): $(FP_DIR)/fp_vectors.py $(FP_DIR)/test.mk
	@echo "test-fp: generating vectors, seed $(FP_GEN_SEED)"
	@mkdir -p $(FP_BUILD)
	$(PYTHON) $(FP_DIR)/fp_vectors.py --out $(FP_BUILD) --seed $(FP_GEN_SEED) --random $(FP_RANDOM) \
	  || (echo "test-fp: FAIL (vectors)"; exit 1)
	@touch $@

$(FP_SIM): $(FP_RTL) $(FP_TB) $(FP_DIR)/test.mk
	@echo "test-fp: building testbench"
	@mkdir -p $(FP_BUILD)
	$(VERILATOR) $(VLT_FLAGS) $(FP_VLT_FLAGS) --top-module tb_fp --Mdir $(FP_BUILD)/obj -o tb_fp $(FP_RTL) $(FP_TB) > $(FP_BUILD)/build.log 2>&1 \
	  || (cat $(FP_BUILD)/build.log; echo "test-fp: FAIL (build)"; exit 1)

test-fp: $(FP_STAMP) $(FP_SIM)
	@echo "test-fp: running, seed $(FP_SIM_SEED), $(FP_STALL)% stalls"
	@$(FP_SIM) $(VLT_RUN) +verilator+seed+$(FP_SIM_SEED) +vectors=$(FP_BUILD) +stall_percent=$(FP_STALL) \
	  && echo "test-fp: PASS" || (echo "test-fp: FAIL"; exit 1)
