# Common primitives: SECDED, FIFO, skid buffer, arbiter, reset synchronizer, RAM wrappers

TESTS += prims

PRIMS_DIR   := dv/unit/prims
PRIMS_BUILD := $(BUILD)/prims
PRIMS_SEEDS := 1 2
PRIMS_RTL   := rtl/fsh_secded_pkg.sv rtl/fsh_secded_enc.sv rtl/fsh_secded_dec.sv \
               rtl/fsh_fifo.sv rtl/fsh_skid.sv rtl/fsh_rr_arb.sv rtl/fsh_rst_sync.sv \
               rtl/fsh_ram_sp.sv rtl/fsh_ram_1r1w.sv
PRIMS_CHK   := dv/chk/fsh_fifo_chk.sv dv/chk/fsh_skid_chk.sv dv/chk/fsh_rr_arb_chk.sv \
               dv/chk/fsh_ram_sp_chk.sv dv/chk/fsh_ram_1r1w_chk.sv
PRIMS_TB    := $(PRIMS_DIR)/tb_secded.sv $(PRIMS_DIR)/tb_rst_sync.sv $(PRIMS_DIR)/tb_fifo.sv \
               $(PRIMS_DIR)/tb_skid.sv $(PRIMS_DIR)/tb_rr_arb.sv $(PRIMS_DIR)/tb_ram.sv \
               $(PRIMS_DIR)/tb_prims.sv

.PHONY: test-prims
test-prims:
	@mkdir -p $(PRIMS_BUILD)
	@echo "prims: checking the committed SECDED table against its generator"
	@$(PYTHON) rtl/fsh_secded_pkg.py -o $(PRIMS_BUILD)/fsh_secded_pkg.sv
	@cmp -s $(PRIMS_BUILD)/fsh_secded_pkg.sv rtl/fsh_secded_pkg.sv || \
	  { echo "FAIL prims: rtl/fsh_secded_pkg.sv differs from its generator"; exit 1; }
	@for seed in $(PRIMS_SEEDS); do \
	  echo "prims: writing SECDED reference vectors, seed $$seed"; \
	  $(PYTHON) $(PRIMS_DIR)/secded_ref.py --package rtl/fsh_secded_pkg.sv --words 3000 \
	    --seed $$seed --out $(PRIMS_BUILD)/secded_vectors_$$seed.txt || \
	    { echo "FAIL prims: reference model"; exit 1; }; \
	done
	@echo "prims: building"
	@$(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_prims \
	  -Mdir $(PRIMS_BUILD)/obj -o tb_prims $(PRIMS_RTL) $(PRIMS_CHK) $(PRIMS_TB) \
	  > $(PRIMS_BUILD)/build.log 2>&1 || \
	  { cat $(PRIMS_BUILD)/build.log; echo "FAIL prims: build"; exit 1; }
	@for seed in $(PRIMS_SEEDS); do \
	  echo "prims: running seed $$seed"; \
	  rm -f $(PRIMS_BUILD)/run_$$seed.rc; \
	  { $(PRIMS_BUILD)/obj/tb_prims $(VLT_RUN) +verilator+seed+$$seed \
	      +secded_vectors=$(PRIMS_BUILD)/secded_vectors_$$seed.txt; \
	    echo $$? > $(PRIMS_BUILD)/run_$$seed.rc; } 2>&1 | tee $(PRIMS_BUILD)/run_$$seed.log; \
	  if [ "$$(cat $(PRIMS_BUILD)/run_$$seed.rc)" != 0 ] || \
	     ! grep -q '^PASS prims' $(PRIMS_BUILD)/run_$$seed.log; then \
	    echo "FAIL prims: seed $$seed"; exit 1; \
	  fi; \
	done
	@echo "PASS prims"
