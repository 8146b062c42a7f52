# Flatten unit and output buffer against a NumPy model of the output rows

TESTS += flat

FLAT_DIR   := dv/unit/flat
FLAT_BUILD := $(BUILD)/flat
FLAT_SEED  := 1
FLAT_RTL   := rtl/fsh_pkg.sv rtl/fsh_fifo.sv rtl/fsh_ram_sp.sv rtl/fsh_bf16_to_fp32.sv \
              rtl/fsh_fp32_to_bf16.sv rtl/fsh_flat.sv
FLAT_CHK   := dv/chk/fsh_fifo_chk.sv dv/chk/fsh_ram_sp_chk.sv dv/chk/fsh_flat_chk.sv
FLAT_TB    := dv/spec/fsh_spec_pkg.sv dv/spec/fsh_spec_k_check.sv $(FLAT_DIR)/tb_flat.sv

# One testbench holds three builds. Each line gives ARRAY_N, D_MAX, F_MAX and
# the sample count, and must match the instances in tb_flat.sv.
FLAT_BUILDS := n16 n8 n2
FLAT_n16    := 16 256 64 48
FLAT_n8     := 8 128 32 64
FLAT_n2     := 2 32 12 80

.PHONY: test-flat
test-flat:
	@mkdir -p $(FLAT_BUILD)
	@for build in $(FLAT_BUILDS); do \
	  case $$build in \
	    n16) set -- $(FLAT_n16);; n8) set -- $(FLAT_n8);; n2) set -- $(FLAT_n2);; \
	  esac; \
	  echo "flat: writing $$build vectors (N=$$1, D_MAX=$$2, F_MAX=$$3, $$4 samples)"; \
	  $(PYTHON) $(FLAT_DIR)/flat_vectors.py --n $$1 --d-max $$2 --f-max $$3 --samples $$4 \
	    --seed $(FLAT_SEED) --out $(FLAT_BUILD)/vectors_$$build.txt || \
	    { echo "FAIL flat: $$build reference model"; exit 1; }; \
	done
	@echo "flat: building"
	@$(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_flat \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
	  -Mdir $(FLAT_BUILD)/obj -o tb_flat $(FLAT_RTL) $(FLAT_CHK) $(FLAT_TB) \
	  > $(FLAT_BUILD)/build.log 2>&1 || \
	  { cat $(FLAT_BUILD)/build.log; echo "FAIL flat: build"; exit 1; }
	@echo "flat: running seed $(FLAT_SEED)"
	@rm -f $(FLAT_BUILD)/run.rc
	@{ $(FLAT_BUILD)/obj/tb_flat $(VLT_RUN) +verilator+seed+$(FLAT_SEED) \
	    $(foreach b,$(FLAT_BUILDS),+vectors_$(b)=$(FLAT_BUILD)/vectors_$(b).txt); \
	  echo $$? > $(FLAT_BUILD)/run.rc; } 2>&1 | tee $(FLAT_BUILD)/run.log
	@if [ "$$(cat $(FLAT_BUILD)/run.rc)" != 0 ] || ! grep -q '^PASS flat' $(FLAT_BUILD)/run.log || \
	   grep -q '^ERROR\|^%Error\|Assertion failed' $(FLAT_BUILD)/run.log; then \
	  echo "FAIL flat"; exit 1; \
	fi
	@echo "PASS flat"
