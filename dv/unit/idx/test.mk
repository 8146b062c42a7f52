# Index fetch

TESTS += idx

IDX_DIR     := dv/unit/idx
IDX_BUILD   := $(BUILD)/idx
IDX_RTL     := rtl/fsh_pkg.sv rtl/fsh_idx_pkg.sv rtl/fsh_idx_recip_pkg.sv \
               rtl/fsh_fifo.sv rtl/fsh_skid.sv rtl/fsh_ram_1r1w.sv rtl/fsh_idx_queue.sv \
               rtl/fsh_idx_recip.sv rtl/fsh_idx_off.sv rtl/fsh_idx_walk.sv \
               rtl/fsh_idx_list.sv rtl/fsh_idx_bag.sv rtl/fsh_idx_row.sv rtl/fsh_idx.sv
IDX_CHK     := dv/chk/fsh_fifo_chk.sv dv/chk/fsh_skid_chk.sv dv/chk/fsh_ram_1r1w_chk.sv \
               dv/chk/fsh_idx_chk.sv dv/chk/fsh_idx_off_chk.sv dv/chk/fsh_idx_list_chk.sv \
               dv/chk/fsh_idx_row_chk.sv
IDX_SIM     := $(IDX_BUILD)/obj/tb_idx
IDX_RSIM    := $(IDX_BUILD)/obj_recip/tb_idx_recip
IDX_MODEL   := $(PYTHON) $(IDX_DIR)/idx_model.py

# Suite, model seed, simulator seed and testbench settings of every run. The rate runs check
# one row request a cycle at 32 lookups a bag, for gather and backward jobs; the sweep runs
# only print their rate.
IDX_RUNS    := mixed:1:11:+bag_stall=30+row_stall=30+creq_stall=20+resp_gap=20+reset_at=30000 \
               mixed:2:12:+bag_stall=60+row_stall=10+creq_stall=50+resp_gap=10+jitter=400 \
               mixed:3:13:+bag_stall=5+row_stall=70+creq_stall=5+latency=20+jitter=0 \
               mixed:7:17:+bag_stall=90+row_stall=0+creq_stall=0+latency=20+jitter=4 \
               fp8:10:20:+bag_stall=20+row_stall=20+creq_stall=10+resp_gap=10+fp8_rows_min=1000 \
               long:4:14:+bag_stall=20+row_stall=20+creq_stall=10+resp_gap=30 \
               big:6:16:+bag_stall=10+row_stall=10+timeout=4000000 \
               rate:5:15:+jitter=16+rate_min=0.99 \
               backward:21:31:+bag_stall=30+row_stall=30+creq_stall=20+resp_gap=20+reset_at=20000 \
               backward:22:32:+bag_stall=5+row_stall=60+creq_stall=5+latency=20+jitter=0 \
               backward_rate0:23:33:+jitter=16+rate_min=0.99 \
               backward_rate1:24:34:+jitter=16+rate_min=0.99 \
               sweep63_8_1:8:18:+jitter=16 \
               sweep63_1_0:9:19:+jitter=16 \
               bsweep63_1_0:9:19:+jitter=16

.PHONY: test-idx

$(IDX_SIM): $(IDX_RTL) $(IDX_CHK) $(IDX_DIR)/tb_idx.sv $(IDX_DIR)/test.mk
	@mkdir -p $(IDX_BUILD)
	@echo "idx: building testbench"
	@$(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_idx \
	  -Mdir $(IDX_BUILD)/obj -o tb_idx $(IDX_RTL) $(IDX_CHK) $(IDX_DIR)/tb_idx.sv \
	  > $(IDX_BUILD)/build.log 2>&1 || \
	  { cat $(IDX_BUILD)/build.log; echo "FAIL idx: build"; exit 1; }

$(IDX_RSIM): rtl/fsh_idx_recip.sv $(IDX_DIR)/tb_idx_recip.sv $(IDX_DIR)/test.mk
	@mkdir -p $(IDX_BUILD)
	@echo "idx: building reciprocal testbench"
	@$(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_idx_recip \
	  -Mdir $(IDX_BUILD)/obj_recip -o tb_idx_recip rtl/fsh_idx_recip.sv \
	  $(IDX_DIR)/tb_idx_recip.sv > $(IDX_BUILD)/build_recip.log 2>&1 || \
	  { cat $(IDX_BUILD)/build_recip.log; echo "FAIL idx: reciprocal build"; exit 1; }

test-idx: $(IDX_SIM) $(IDX_RSIM)
	@mkdir -p $(IDX_BUILD)
	@echo "idx: checking the committed reciprocal table against its generator"
	@$(PYTHON) rtl/fsh_idx_recip_pkg.py -o $(IDX_BUILD)/fsh_idx_recip_pkg.sv
	@cmp -s $(IDX_BUILD)/fsh_idx_recip_pkg.sv rtl/fsh_idx_recip_pkg.sv || \
	  { echo "FAIL idx: rtl/fsh_idx_recip_pkg.sv differs from its generator"; exit 1; }
	@echo "idx: reciprocal unit"
	@$(IDX_MODEL) --suite recip --seed 7 --out $(IDX_BUILD)/recip.txt || \
	  { echo "FAIL idx: reference model"; exit 1; }
	@{ $(IDX_RSIM) $(VLT_RUN) +verilator+seed+7 +vectors=$(IDX_BUILD)/recip.txt; \
	   echo $$? > $(IDX_BUILD)/recip.rc; } 2>&1 | tee $(IDX_BUILD)/recip.log
	@if [ "$$(cat $(IDX_BUILD)/recip.rc)" != 0 ] || ! grep -q '^PASS idx_recip' $(IDX_BUILD)/recip.log; then \
	  echo "FAIL idx: reciprocal unit"; exit 1; fi
	@for run in $(IDX_RUNS); do \
	  suite=$$(echo $$run | cut -d: -f1); mseed=$$(echo $$run | cut -d: -f2); \
	  sseed=$$(echo $$run | cut -d: -f3); opts=$$(echo $$run | cut -d: -f4 | tr '+' ' '); \
	  dir=$(IDX_BUILD)/$$suite-$$mseed; \
	  echo "idx: suite $$suite, model seed $$mseed, simulator seed $$sseed"; \
	  $(IDX_MODEL) --suite $$suite --seed $$mseed --out $$dir || \
	    { echo "FAIL idx: reference model for $$suite"; exit 1; }; \
	  args=""; for o in $$opts; do args="$$args +$$o"; done; \
	  { $(IDX_SIM) $(VLT_RUN) +verilator+seed+$$sseed +dir=$$dir $$args; \
	    echo $$? > $$dir/run.rc; } 2>&1 | tee $$dir/run.log; \
	  if [ "$$(cat $$dir/run.rc)" != 0 ] || ! grep -q '^PASS idx' $$dir/run.log; then \
	    echo "FAIL idx: suite $$suite seed $$mseed"; exit 1; \
	  fi; \
	done
	@echo "PASS idx"
