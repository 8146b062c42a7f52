# Row request issuer and reorder buffer

TESTS += rob rob_gather

ROB_DIR    := dv/unit/rob
ROB_BUILD  := $(BUILD)/rob
ROB_RTL    := rtl/fsh_pkg.sv rtl/fsh_fifo.sv rtl/fsh_skid.sv rtl/fsh_rr_arb.sv \
              rtl/fsh_ram_1r1w.sv rtl/fsh_issue.sv rtl/fsh_rob_rport.sv rtl/fsh_rob_bagq.sv \
              rtl/fsh_rob_win.sv rtl/fsh_rob.sv
ROB_CHK    := dv/chk/fsh_fifo_chk.sv dv/chk/fsh_skid_chk.sv dv/chk/fsh_rr_arb_chk.sv \
              dv/chk/fsh_ram_1r1w_chk.sv dv/chk/fsh_issue_chk.sv dv/chk/fsh_rob_chk.sv \
              dv/chk/fsh_rob_win_chk.sv
ROB_TB     := $(ROB_DIR)/tb_rob.sv

# Loops stay rolled and the C++ is compiled at -O1, not -O2, which cuts a
# coverage build to under a third of its CPU time. At -O0 the runs took nine
# times as long. test-rob_gather takes the same flags, so that ccache finds its
# build among those of test-rob.
ROB_VLT_FLAGS := $(ROB_DIR)/rob.vlt --unroll-count 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O0"
# Build name, parameters, then seed:phases runs
ROB_CONFIGS := two:-GNUM_RD_PORTS=2:-GIDS_PER_PORT=64:1=all:2=mixed \
               one:-GNUM_RD_PORTS=1:-GIDS_PER_PORT=4:3=mixed,ctl_shared,hot,direct

.PHONY: test-rob
test-rob:
	@mkdir -p $(ROB_BUILD)
	@for cfg in $(ROB_CONFIGS); do \
	  name=$${cfg%%:*}; rest=$${cfg#*:}; \
	  ports=$${rest%%:*}; rest=$${rest#*:}; \
	  ids=$${rest%%:*}; runs=$$(echo $${rest#*:} | tr ':' ' '); \
	  echo "rob: building $$name ($$ports $$ids)"; \
	  $(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_rob $$ports $$ids $(ROB_VLT_FLAGS) \
	    -Mdir $(ROB_BUILD)/$$name -o tb_rob $(ROB_RTL) $(ROB_CHK) $(ROB_TB) \
	    > $(ROB_BUILD)/build_$$name.log 2>&1 || \
	    { tail -40 $(ROB_BUILD)/build_$$name.log; echo "FAIL rob: build $$name"; exit 1; }; \
	  for run in $$runs; do \
	    seed=$${run%%=*}; phases=$${run#*=}; \
	    log=$(ROB_BUILD)/run_$${name}_$$seed.log; \
	    echo "rob: running $$name seed $$seed phases $$phases"; \
	    { $(ROB_BUILD)/$$name/tb_rob $(VLT_RUN) +verilator+seed+$$seed +seed=$$seed +phases=$$phases; \
	      echo $$? > $$log.rc; } 2>&1 | tee $$log; \
	    if [ "$$(cat $$log.rc)" != 0 ] || ! grep -q '^PASS rob' $$log || grep -q '%Error' $$log; then \
	      echo "FAIL rob: $$name seed $$seed"; exit 1; \
	    fi; \
	  done; \
	done
	@echo "PASS rob"

# Release throughput at BF16 D = 128 with long and short bags, 200-cycle memory latency
ROB_WRITE_LAT := 20

.PHONY: test-rob_gather
test-rob_gather:
	@mkdir -p $(BUILD)/rob_gather
	@echo "rob_gather: building"
	@$(VERILATOR) $(VLT_FLAGS) --timescale 1ns/1ps --top-module tb_rob -GNUM_RD_PORTS=2 -GIDS_PER_PORT=64 $(ROB_VLT_FLAGS) \
	  -Mdir $(BUILD)/rob_gather/obj -o tb_rob $(ROB_RTL) $(ROB_CHK) $(ROB_TB) \
	  > $(BUILD)/rob_gather/build.log 2>&1 || \
	  { tail -40 $(BUILD)/rob_gather/build.log; echo "FAIL rob_gather: build"; exit 1; }
	@echo "rob_gather: running seed 4, write latency $(ROB_WRITE_LAT)"
	@{ $(BUILD)/rob_gather/obj/tb_rob $(VLT_RUN) +verilator+seed+4 +seed=4 +phases=throughput,throughput_short \
	    +write_lat=$(ROB_WRITE_LAT); echo $$? > $(BUILD)/rob_gather/run.rc; } 2>&1 | \
	  tee $(BUILD)/rob_gather/run.log
	@if [ "$$(cat $(BUILD)/rob_gather/run.rc)" != 0 ] || ! grep -q '^PASS rob' $(BUILD)/rob_gather/run.log || \
	    grep -q '%Error' $(BUILD)/rob_gather/run.log; then echo "FAIL rob_gather"; exit 1; fi
	@echo "PASS rob_gather"
