# Top-level tests: first job and seeded random jobs, directed cases, performance measurements

TESTS += top top-directed

TOP_DIR        := dv/top
TOP_BUILD      := $(BUILD)/top
TOP_BUILDS     := default small mid
TOP_SEEDS      := 1 2 3
TOP_RESET_SEED := 2
TOP_TIMEOUT    := 600
TOP_FILELIST   ?= rtl/fsh.f
TOP_RTL        := $(shell cat $(TOP_FILELIST) 2>/dev/null)
TOP_AXI_CHK    := dv/chk/fsh_rst_sync_model.sv dv/chk/fsh_axi_rd_chk.sv dv/chk/fsh_axi_wr_chk.sv \
                  dv/chk/fsh_axil_chk.sv
TOP_UNIT_CHK   := $(foreach c,$(wildcard dv/chk/fsh_*_chk.sv),\
                    $(if $(filter rtl/$(notdir $(c:_chk.sv=.sv)),$(TOP_RTL)),$(c)))
TOP_TB         := dv/spec/fsh_spec_pkg.sv dv/spec/fsh_spec_k_check.sv $(TOP_DIR)/tb_top_pkg.sv $(TOP_DIR)/tb_axi_rd_mem.sv \
                  $(TOP_DIR)/tb_axi_wr_mem.sv $(TOP_DIR)/tb_ia_latency_mon.sv $(TOP_DIR)/tb_perf_mon.sv \
                  $(TOP_DIR)/tb_top.sv
TOP_PARAMS_default :=
TOP_PARAMS_small   := -GARRAY_N=8 -GNUM_RD_PORTS=1 -GD_MAX=64 -GF_MAX=16 \
                      -GHOT_SETS=128 -GHOT_WAYS=4 -GHOT_BEATS=512 \
                      -GGRAD_WORDS=64 -GGRAD_SETS=32 -GGRAD_WAYS=4
TOP_PARAMS_mid     := -GARRAY_N=8 -GNUM_RD_PORTS=2 -GIDS_PER_PORT=16 -GD_MAX=128 -GF_MAX=40 \
                      -GHOT_SETS=64 -GHOT_WAYS=2 -GHOT_BEATS=256 \
                      -GGRAD_WORDS=32 -GGRAD_SETS=8 -GGRAD_WAYS=2

# The latency monitor reads documented inter-unit nets of fsh_top and, while fsh_flat is RTL,
# the write enables of its output buffer. TOP_IA_LATENCY=0 leaves it out. The gather
# measurement reads the pooling unit's input, so every build carries those nets too.
# A file list without fsh_hot is an engine without the cache, whose top has no HOT_*
# parameters and no lookup nets for the cache cover points. Likewise a file list without
# fsh_grad has no GRAD_* parameters, and its cases hold no backward job.
TOP_IA_LATENCY ?= 1
TOP_DEFINES    := $(if $(filter 1,$(TOP_IA_LATENCY)),+define+FSH_IA_LATENCY_MON) +define+FSH_PERF_NETS \
                  $(if $(filter rtl/fsh_flat.sv,$(TOP_RTL)),+define+FSH_FLAT_RTL) \
                  $(if $(filter rtl/fsh_hot.sv,$(TOP_RTL)),+define+FSH_HOT_RTL) \
                  $(if $(filter rtl/fsh_grad.sv,$(TOP_RTL)),+define+FSH_GRAD_RTL)

# Compile tb_top's C++ at -O1 instead of -Os. Its builds take most of the CPU time of the top-level
# groups and its runs are short. On the mid build a build takes a third less CPU time at -O1 and a
# run about 1.4 times as long.
TOP_OPT ?= -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

# Leave constant loops rolled, in the RTL as in the testbench, to keep the C++ smaller. The
# control file leaves the files in dv/ out of line and branch coverage, which the report counts
# in rtl/ only. Their cover points and covergroups are still counted.
TOP_VLT ?= $(TOP_DIR)/top.vlt --unroll-count 4

# Build tb_top: $(1) build folder, $(2) build name, $(3) extra defines
define top_verilate
$(VERILATOR) $(VLT_FLAGS) $(TOP_OPT) $(TOP_VLT) --timescale 1ns/1ps --top-module tb_top $(TOP_PARAMS_$(2)) $(TOP_DEFINES) $(3) \
  -Mdir $(1)/obj -o tb_top -f $(TOP_FILELIST) $(TOP_AXI_CHK) $(TOP_UNIT_CHK) $(TOP_TB) \
  > $(1)/build.log 2>&1; echo $$? > $(1)/build.rc
endef

# Build tb_top once per tested build for test-top, test-top-directed and measure-overlap.
# Groups started in parallel by make test wait on the build's lock, and the one that gets
# it second finds the build current and skips it. A failed build is tried again.
TOP_BUILD_JOBS ?= 3
TOP_BUILD_DEPS  = $(TOP_RTL) $(TOP_AXI_CHK) $(TOP_UNIT_CHK) $(TOP_TB) $(TOP_DIR)/test.mk $(TOP_DIR)/top.vlt
TOP_SHARED      := $(addprefix top-build/,$(TOP_BUILDS))

.PHONY: top-builds $(TOP_SHARED)
top-builds:
	@$(MAKE) --no-print-directory -j$(TOP_BUILD_JOBS) $(TOP_SHARED)

$(TOP_SHARED): top-build/%:
	@mkdir -p $(TOP_BUILD)/$*
	@exec 9> $(TOP_BUILD)/$*.lock; flock 9; \
	dir=$(TOP_BUILD)/$*; flags='$(VLT_FLAGS) $(TOP_OPT) $(TOP_VLT) $(TOP_PARAMS_$*) $(TOP_DEFINES)'; \
	if [ "$$(cat $$dir/build.rc 2>/dev/null)" = 0 ] && [ "$$(cat $$dir/build.flags 2>/dev/null)" = "$$flags" ] && \
	   [ -z "$$(find $(TOP_BUILD_DEPS) -newer $$dir/build.rc)" ]; then \
	  echo "top: tb_top of the $* build is current"; \
	else \
	  echo "top: building tb_top, $* build"; rm -f $$dir/build.flags; \
	  $(call top_verilate,$$dir,$*); \
	  echo "$$flags" > $$dir/build.flags; \
	  echo "top: tb_top of the $* build done, exit $$(cat $$dir/build.rc)"; \
	fi

# Start every build, generate every job in one generator process while they compile, then run
# each build's jobs as soon as its own build is done
TOP_RUNS := first_fp32_f2 $(addprefix random_,$(TOP_SEEDS))

.PHONY: test-top
test-top:
	@mkdir -p $(TOP_BUILD)
	@$(MAKE) --no-print-directory top-builds & \
	for build in $(TOP_BUILDS); do \
	  for run in $(TOP_RUNS); do \
	    dir=$(TOP_BUILD)/$$build/$$run; rm -rf $$dir $$dir.gen.log; \
	    case $$run in first_fp32_f2) gen="--case dv/tests/cases/first_fp32_f2.json";; \
	      *) gen="--random $${run#random_}";; esac; \
	    echo "$$gen --build $$build --out $$dir"; \
	  done; \
	done > $(TOP_BUILD)/cases.txt; \
	echo "top: generating $(words $(TOP_RUNS)) jobs on each build"; \
	$(PYTHON) dv/model/fsh_gen.py --batch $(TOP_BUILD)/cases.txt > $(TOP_BUILD)/gen.log 2>&1; \
	tail -n 1 $(TOP_BUILD)/gen.log; \
	failed=""; \
	for build in $(TOP_BUILDS); do \
	  $(MAKE) --no-print-directory top-build/$$build; \
	  if [ "$$(cat $(TOP_BUILD)/$$build/build.rc)" != 0 ]; then \
	    tail -n 30 $(TOP_BUILD)/$$build/build.log; \
	    echo "top: $$build build failed, see $(TOP_BUILD)/$$build/build.log"; \
	    failed="$$failed $$build/build"; continue; \
	  fi; \
	  for run in $(TOP_RUNS); do \
	    dir=$(TOP_BUILD)/$$build/$$run; seed=$${run#random_}; extra=""; \
	    if [ $$run = first_fp32_f2 ]; then seed=1; \
	    elif [ $$seed = $(TOP_RESET_SEED) ]; then extra="+reset_mid"; fi; \
	    cat $$dir/gen.log 2>/dev/null; \
	    if [ "$$(cat $$dir/gen.rc 2>/dev/null)" != 0 ]; then \
	      echo "top: $$build build, $$run: generator failed, see $$dir/gen.log"; \
	      failed="$$failed $$build/$$run"; continue; \
	    fi; \
	    echo "top: $$build build, $$run: running seed $$seed $$extra"; \
	    case " $(COV_TOP_PLAIN) " in *" $$build "*) args="$(VLT_RUN_PLAIN)";; *) args="$(VLT_RUN)";; esac; \
	    start=$$(date +%s%N); \
	    { timeout $(TOP_TIMEOUT) $(TOP_BUILD)/$$build/obj/tb_top $$args +verilator+seed+$$seed \
	        +case=$$dir $$extra; echo $$? > $$dir/run.rc; } 2>&1 | tee $$dir/run.log; \
	    $(call top_run_time,$$dir,$$start); \
	    echo "top: $$build build, $$run: $$(cat $$dir/time)"; \
	    if [ "$$(cat $$dir/run.rc)" != 0 ] || ! grep -q '^PASS top' $$dir/run.log; then \
	      echo "top: $$build build, $$run: FAILED (exit $$(cat $$dir/run.rc)), see $$dir/run.log"; \
	      failed="$$failed $$build/$$run"; \
	    fi; \
	  done; \
	done; \
	wait; \
	if [ -n "$$failed" ]; then echo "FAIL top:$$failed"; exit 1; fi; \
	echo "PASS top"

# Directed cases, each named after the file in dv/tests/cases that describes it
TOP_DIRECTED_BUILD := $(BUILD)/top-directed
TOP_DIRECTED_JOBS  ?= 4
TOP_DIRECTED_BOTH  := starve_d16 long_bag_first_d64 mean_then_weighted offset_decerr bf16_d80_unaligned \
                      first_error_order empty_bag_mean slverr_last_row reset_mid_traffic \
                      desc_err_behind_held_b back_to_back_tables cq_full quantized ecc_clean registers \
                      ecc_inject stray_after_reset cycle_stamps stop_idle_reset cq_full_reset \
                      stray_b_then_gather
TOP_DIRECTED_FP8   := fp8_specials fp8_nan_review fp8_4k_rows fp8_code7 fp8_all_formats
TOP_DIRECTED_HOT   := hot_pin_mixed hot_odd_beats hot_neighbour_ue hot_dup hot_ring hot_4k_fail hot_inject \
                      hot_stale hot_full hot_reset hot_reset_gather hot_stop hot_ue_wide
TOP_DIRECTED_CLEAR := counter_clear counter_clear_ue counter_clear_parity
TOP_DIRECTED_default := $(TOP_DIRECTED_BOTH) starve_d256 long_bag_first_d128 d256_then_d64 d64_then_d256 \
                        f_not_multiple_n16 latency_every_f_n16 $(TOP_DIRECTED_FP8) $(TOP_DIRECTED_HOT) \
                        $(TOP_DIRECTED_CLEAR)
TOP_DIRECTED_small   := $(TOP_DIRECTED_BOTH) f_not_multiple_n8 latency_every_f_n8 $(TOP_DIRECTED_FP8) \
                        $(TOP_DIRECTED_HOT) $(TOP_DIRECTED_CLEAR)
TOP_DIRECTED_mid     := latency_every_f_mid $(TOP_DIRECTED_FP8) hot_ue_wide

# The ci share leaves out 24 small-build runs of cases that also run on the default build. They hit
# no coverage point, on any build, that the group's other runs miss. The full size runs every case
# on every build it is written for.
TOP_DIRECTED_ci_default   := $(TOP_DIRECTED_default)
TOP_DIRECTED_ci_small     := f_not_multiple_n8 latency_every_f_n8 back_to_back_tables first_error_order \
                             reset_mid_traffic registers ecc_inject cq_full_reset fp8_4k_rows fp8_code7 \
                             hot_dup hot_full hot_reset_gather hot_stale hot_ue_wide hot_4k_fail \
                             stray_b_then_gather $(TOP_DIRECTED_CLEAR)
TOP_DIRECTED_ci_mid       := $(TOP_DIRECTED_mid)
TOP_DIRECTED_full_default := $(TOP_DIRECTED_default)
TOP_DIRECTED_full_small   := $(TOP_DIRECTED_small)
TOP_DIRECTED_full_mid     := $(TOP_DIRECTED_mid)
TOP_DIRECTED_SHARE = $(TOP_DIRECTED_$(TEST_SIZE)_$(1))
TOP_DIRECTED_RUNS := $(foreach b,$(TOP_BUILDS),$(addprefix top-directed-run/$(b)/,$(call TOP_DIRECTED_SHARE,$(b))))

# Generate, run and judge one case: $(1) run folder, $(2) build folder, $(3) case name, $(4) label.
# With $(5) set, the case was generated into the run folder beforehand and left its exit code there.
define top_run_case
dir=$(1); $(if $(5),,rm -rf $$dir;) mkdir -p $$dir; rm -f $$dir/result; \
if [ "$$(cat $(2)/build.rc 2>/dev/null)" != 0 ]; then \
  echo "FAIL no testbench build" > $$dir/result; \
elif ! $(if $(5),[ "$$(cat $$dir/gen.rc 2>/dev/null)" = 0 ], \
    $(PYTHON) dv/model/fsh_gen.py --case dv/tests/cases/$(3).json --build $(notdir $(2)) \
    --out $$dir > $$dir/gen.log 2>&1); then \
  echo "FAIL generator, see $$dir/gen.log" > $$dir/result; \
else \
  seed=$$(sed -n 's/^seed //p' $$dir/config.txt); start=$$(date +%s%N); \
  timeout $(TOP_TIMEOUT) $(2)/obj/tb_top $(VLT_RUN) +verilator+seed+$$seed +case=$$dir \
    $$(cat $$dir/plusargs.txt) > $$dir/run.log 2>&1; rc=$$?; \
  $(call top_run_time,$$dir,$$start); \
  grep '^measure:' $$dir/run.log; \
  if [ $$rc = 0 ] && grep -q '^PASS top' $$dir/run.log; then echo "PASS, $$(cat $$dir/time)" > $$dir/result; \
  else echo "FAIL exit $$rc, $$(cat $$dir/time), see $$dir/run.log" > $$dir/result; \
    grep -m 12 -E '^(ERROR|MISS|FAIL|%Error)' $$dir/run.log | sed 's|^|$(4): |'; fi; \
fi; \
echo "$(4): $$(cat $$dir/result)"
endef

# Write the simulated cycles and wall time of a run into its folder: $(1) run folder, $(2) start in ns
define top_run_time
{ cycles=$$(sed -n 's/^top: \([0-9]*\) cycles, .*/\1/p' $(1)/run.log | tail -n 1); \
  echo "$${cycles:-unknown} cycles, $$(( ($$(date +%s%N) - $(2)) / 1000000 )) ms" > $(1)/time; }
endef

.PHONY: test-top-directed
test-top-directed:
	@echo "top-directed: running $(words $(TOP_DIRECTED_RUNS)) cases, $(TEST_SIZE) size, $(TOP_DIRECTED_JOBS) at a time"
	@$(MAKE) --no-print-directory -j$(TOP_DIRECTED_JOBS) $(addprefix top-directed-build/,$(TOP_BUILDS))
	@for build in $(TOP_BUILDS); do \
	  if [ "$$(cat $(TOP_BUILD)/$$build/build.rc)" != 0 ]; then \
	    tail -n 30 $(TOP_BUILD)/$$build/build.log; \
	    echo "top-directed: $$build build failed, see $(TOP_BUILD)/$$build/build.log"; \
	  fi; \
	done
	@failed=""; \
	for run in $(patsubst top-directed-run/%,%,$(TOP_DIRECTED_RUNS)); do \
	  if ! grep -q '^PASS' $(TOP_DIRECTED_BUILD)/$$run/result 2>/dev/null; then failed="$$failed $$run"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL top-directed:$$failed"; exit 1; fi; \
	echo "PASS top-directed"

# Generate each build's cases in one generator process, then run them as soon as the build is
# done. The case runs share the job slots of the parent make. A run started on its own
# generates its case itself.
TOP_DIRECTED_PREGEN ?=

.PHONY: $(addprefix top-directed-build/,$(TOP_BUILDS))
$(addprefix top-directed-build/,$(TOP_BUILDS)): top-directed-build/%:
	@mkdir -p $(TOP_DIRECTED_BUILD)/$*
	@rm -rf $(addprefix $(TOP_DIRECTED_BUILD)/$*/,$(TOP_DIRECTED_$*))
	@printf -- '--case dv/tests/cases/%s.json --build $* --out $(TOP_DIRECTED_BUILD)/$*/%s\n' \
	  $(foreach c,$(call TOP_DIRECTED_SHARE,$*),$(c) $(c)) > $(TOP_DIRECTED_BUILD)/$*/cases.txt
	@echo "top-directed: generating $(words $(call TOP_DIRECTED_SHARE,$*)) cases, $* build"
	@$(PYTHON) dv/model/fsh_gen.py --batch $(TOP_DIRECTED_BUILD)/$*/cases.txt \
	  > $(TOP_DIRECTED_BUILD)/$*/gen.log 2>&1; tail -n 1 $(TOP_DIRECTED_BUILD)/$*/gen.log
	@$(MAKE) --no-print-directory top-build/$*
	@$(MAKE) --no-print-directory TOP_DIRECTED_PREGEN=1 $(filter top-directed-run/$*/%,$(TOP_DIRECTED_RUNS))

.PHONY: $(TOP_DIRECTED_RUNS)
$(TOP_DIRECTED_RUNS): top-directed-run/%:
	@echo "top-directed: $*: running"
	@$(call top_run_case,$(TOP_DIRECTED_BUILD)/$*,$(TOP_BUILD)/$(firstword $(subst /, ,$*)),$(lastword $(subst /, ,$*)),top-directed: $*,$(TOP_DIRECTED_PREGEN))

# Performance measurements on the shared default build, and gather with hits on the small build
.PHONY: measure measure-gather measure-overlap measure-hot test-measure test-measure-hot
measure: measure-gather measure-overlap measure-hot

# The measurements also run with the test groups, so a missed target fails CI. Gather with hits
# is a group of its own, so that it can be listed in KNOWN_FAIL without hiding the others
TESTS += measure measure-hot
test-measure: measure-gather measure-overlap
test-measure-hot: measure-hot

measure-overlap: top-build/default
	@if [ "$$(cat $(TOP_BUILD)/default/build.rc)" != 0 ]; then \
	  tail -n 30 $(TOP_BUILD)/default/build.log; echo "measure-overlap: build failed"; fi
	@echo "measure-overlap: running measure_overlap"
	@$(call top_run_case,$(BUILD)/measure-overlap/default/run,$(TOP_BUILD)/default,measure_overlap,measure-overlap)
	@grep -q '^PASS' $(BUILD)/measure-overlap/default/run/result

# The FP8 run gives a figure beside the BF16 target, not a target of its own. It fails the
# measurement only when it does not pass or prints no figure
GATHER_DIR := $(BUILD)/measure-gather/default
GATHER_FIGURE := sed -n 's/^measure: gather into the pooling unit //p'

measure-gather: top-build/default
	@if [ "$$(cat $(TOP_BUILD)/default/build.rc)" != 0 ]; then \
	  tail -n 30 $(TOP_BUILD)/default/build.log; echo "measure-gather: build failed"; fi
	@echo "measure-gather: running measure_gather"
	@$(call top_run_case,$(GATHER_DIR)/run,$(TOP_BUILD)/default,measure_gather,measure-gather)
	@echo "measure-gather: running fp8_gather"
	@$(call top_run_case,$(GATHER_DIR)/fp8,$(TOP_BUILD)/default,fp8_gather,measure-gather fp8)
	@bf16=$$($(GATHER_FIGURE) $(GATHER_DIR)/run/run.log 2>/dev/null); \
	fp8=$$($(GATHER_FIGURE) $(GATHER_DIR)/fp8/run.log 2>/dev/null); \
	echo "measure-gather: BF16 rows at D = 128 into the pooling unit: $${bf16:-not measured}"; \
	echo "measure-gather: FP8 E4M3 rows at D = 256 into the pooling unit: $${fp8:-not measured}"; \
	failed=""; \
	grep -q '^PASS' $(GATHER_DIR)/run/result || failed="$$failed BF16"; \
	if ! grep -q '^PASS' $(GATHER_DIR)/fp8/result || [ -z "$$fp8" ]; then failed="$$failed FP8"; fi; \
	if [ -n "$$failed" ]; then echo "measure-gather: FAILED:$$failed"; exit 1; fi

# The BF16 gather case again at other testbench seeds, on the same memory contents. The memory
# models, register accesses and completion polls share one random stream, so changed sources
# see other read latencies at the same seed. Compare sources by the mean over seeds and by the
# job time between the stamps, which leaves out the testbench's own accesses. No target, not in CI
GATHER_SEEDS     ?= $(shell seq 1 32)
GATHER_SEEDS_DIR := $(BUILD)/measure-gather/seeds

.PHONY: measure-gather-seeds
measure-gather-seeds: top-build/default
	@if [ -z "$(strip $(GATHER_SEEDS))" ]; then echo "measure-gather-seeds: GATHER_SEEDS is empty"; exit 1; fi
	@if [ "$$(cat $(TOP_BUILD)/default/build.rc)" != 0 ]; then \
	  tail -n 30 $(TOP_BUILD)/default/build.log; echo "measure-gather-seeds: build failed"; exit 1; fi
	@dir=$(GATHER_SEEDS_DIR); rm -rf $$dir; mkdir -p $$dir; \
	echo "measure-gather-seeds: generating measure_gather"; \
	if ! $(PYTHON) dv/model/fsh_gen.py --case dv/tests/cases/measure_gather.json --build default \
	    --out $$dir/case > $$dir/gen.log 2>&1; then \
	  cat $$dir/gen.log; echo "measure-gather-seeds: generator failed"; exit 1; fi; \
	failed=""; \
	for seed in $(GATHER_SEEDS); do \
	  log=$$dir/seed_$$seed.log; \
	  echo "measure-gather-seeds: running seed $$seed"; \
	  timeout $(TOP_TIMEOUT) $(TOP_BUILD)/default/obj/tb_top $(VLT_RUN) +verilator+seed+$$seed \
	    +case=$$dir/case $$(cat $$dir/case/plusargs.txt) > $$log 2>&1; rc=$$?; \
	  pool=$$(sed -n 's/^measure: gather into the pooling unit \([0-9.]*\) .*/\1/p' $$log); \
	  port=$$(sed -n 's/^measure: gather at the read ports \([0-9.]*\) .*/\1/p' $$log); \
	  took=$$(sed -n 's/^measure: job 0 took \([0-9]*\) cycles .*/\1/p' $$log); \
	  if [ $$rc = 0 ] && grep -q '^PASS top' $$log && [ -n "$$pool" ] && [ -n "$$port" ] && [ -n "$$took" ]; then \
	    echo "measure-gather-seeds: seed $$seed: $$pool into the pooling unit, $$port at the read ports," \
	         "job $$took cycles from start to end stamp"; \
	    echo "$$pool $$port $$took" >> $$dir/figures; \
	  else echo "measure-gather-seeds: seed $$seed: FAILED (exit $$rc), see $$log"; failed="$$failed $$seed"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "measure-gather-seeds: FAILED seeds:$$failed"; exit 1; fi; \
	awk '{ for (i = 1; i <= 3; i++) { sum[i] += $$i; if (NR == 1 || $$i < lo[i]) lo[i] = $$i; \
	       if (NR == 1 || $$i > hi[i]) hi[i] = $$i } } \
	     END { printf "measure-gather-seeds: %d seeds: %.4f (%.3f to %.3f) into the pooling unit, " \
	           "%.4f (%.3f to %.3f) at the read ports, job %.1f (%d to %d) cycles\n", NR, \
	           sum[1] / NR, lo[1], hi[1], sum[2] / NR, lo[2], hi[2], sum[3] / NR, lo[3], hi[3] }' $$dir/figures

# Gather with hits on the small build, then the same gather with the cache emptied first, which
# has no target of its own. A miss with the row table full also prints the architecture's
# estimate of the entries the run needs
MEASURE_HOT_DIR    := $(BUILD)/measure-hot/small
MEASURE_HOT_FIGURE  = sed -n 's/^measure: $(1) //p' $(MEASURE_HOT_DIR)/$(2)/run.log 2>/dev/null
MEASURE_HOT_BURSTS  = sed -n 's/^measure: row bursts \([0-9]*\) issued, \([0-9]*\) predicted .*/\$(1)/p' \
                      $(MEASURE_HOT_DIR)/$(2)/run.log 2>/dev/null

measure-hot: top-build/small
	@if [ "$$(cat $(TOP_BUILD)/small/build.rc)" != 0 ]; then \
	  tail -n 30 $(TOP_BUILD)/small/build.log; echo "measure-hot: build failed"; fi
	@echo "measure-hot: running measure_hot"
	@$(call top_run_case,$(MEASURE_HOT_DIR)/pin,$(TOP_BUILD)/small,measure_hot,measure-hot)
	@echo "measure-hot: running measure_hot_nopin"
	@$(call top_run_case,$(MEASURE_HOT_DIR)/nopin,$(TOP_BUILD)/small,measure_hot_nopin,measure-hot nopin)
	@failed=""; \
	for run in pin nopin; do \
	  case $$run in pin) label="75% of lookups to pinned rows";; *) label="no pinned rows";; esac; \
	  rate=$$($(call MEASURE_HOT_FIGURE,gather into the pooling unit,$$run)); \
	  peak=$$($(call MEASURE_HOT_FIGURE,row table peak occupancy,$$run)); \
	  echo "measure-hot: $$label, into the pooling unit: $${rate:-not measured}"; \
	  echo "measure-hot: $$label, row table peak occupancy: $${peak:-not measured}"; \
	  grep -q '^PASS' $(MEASURE_HOT_DIR)/$$run/result || failed="$$failed $$run"; \
	  if [ -z "$$rate" ] || [ -z "$$peak" ]; then failed="$$failed $$run/figures"; fi; \
	done; \
	pin=$$($(call MEASURE_HOT_BURSTS,1,pin)); nopin=$$($(call MEASURE_HOT_BURSTS,1,nopin)); \
	pin_model=$$($(call MEASURE_HOT_BURSTS,2,pin)); nopin_model=$$($(call MEASURE_HOT_BURSTS,2,nopin)); \
	if [ -n "$$pin" ] && [ -n "$$nopin" ] && [ -n "$$pin_model" ] && [ -n "$$nopin_model" ]; then \
	  echo "measure-hot: row bursts saved $$((nopin - pin)) ($$nopin without pins, $$pin with)," \
	       "model $$((nopin_model - pin_model)) ($$nopin_model, $$pin_model)"; \
	else echo "measure-hot: row bursts not measured"; failed="$$failed bursts"; fi; \
	peak=$$($(call MEASURE_HOT_FIGURE,row table peak occupancy,pin)); \
	if grep -q 'misses the target' $(MEASURE_HOT_DIR)/pin/run.log 2>/dev/null && [ -n "$$peak" ] && \
	   [ "$$(echo "$$peak" | cut -d' ' -f1)" = "$$(echo "$$peak" | cut -d' ' -f3)" ]; then \
	  latency=$$($(call MEASURE_HOT_FIGURE,missed rows arrive,pin) | cut -d' ' -f1); \
	  if [ -n "$$latency" ]; then \
	    echo "measure-hot: the target is missed with the row table full, where the architecture's" \
	         "estimate 0.9 x (L + 52) gives $$(awk "BEGIN { printf \"%.0f\", 0.9 * ($$latency + 52) }")" \
	         "entries at L = $$latency cycles"; \
	  else echo "measure-hot: the target is missed with the row table full, L not measured"; \
	    failed="$$failed latency"; fi; \
	  echo "measure-hot: row table mean occupancy $$($(call MEASURE_HOT_FIGURE,row table mean occupancy,pin))"; \
	fi; \
	echo "measure-hot: $$(cat $(MEASURE_HOT_DIR)/pin/time 2>/dev/null) with pins," \
	     "$$(cat $(MEASURE_HOT_DIR)/nopin/time 2>/dev/null) without"; \
	if [ -n "$$failed" ]; then echo "measure-hot: FAILED:$$failed"; exit 1; fi

# Backward jobs: directed cases and seeded random cases with backward jobs among the gathers,
# a group of its own so that it can be listed in KNOWN_FAIL while the backward unit is new
TESTS += top-grad

TOP_GRAD_BUILD  := $(BUILD)/top-grad
TOP_GRAD_BOTH   := grad_modes grad_every_d grad_close_set grad_close_hit grad_close_words grad_repeat \
                   grad_read_hold grad_inject grad_errors grad_empty_mean grad_ring grad_reset_flush \
                   grad_reset_collect grad_stop
TOP_GRAD_default := $(TOP_GRAD_BOTH) grad_tables grad_pinned
TOP_GRAD_small   := $(TOP_GRAD_BOTH) grad_tables_small grad_pinned_small
TOP_GRAD_mid     := grad_modes grad_every_d grad_close_set_mid grad_close_hit_mid grad_close_words grad_repeat \
                    grad_read_hold_mid grad_empty_mean grad_ring

# The ci share runs every case on the default build and on the other builds the cases whose
# groups close differently there
TOP_GRAD_ci_default   := $(TOP_GRAD_default)
TOP_GRAD_ci_small     := grad_close_hit grad_close_words grad_read_hold grad_pinned_small grad_tables_small \
                         grad_reset_flush
TOP_GRAD_ci_mid       := grad_close_set_mid grad_close_hit_mid grad_read_hold_mid grad_close_words
TOP_GRAD_full_default := $(TOP_GRAD_default)
TOP_GRAD_full_small   := $(TOP_GRAD_small)
TOP_GRAD_full_mid     := $(TOP_GRAD_mid)
TOP_GRAD_SEEDS_ci     := 1 2 3
TOP_GRAD_SEEDS_full   := 1 2 3 4 5 6 7 8
TOP_GRAD_SHARE = $(TOP_GRAD_$(TEST_SIZE)_$(1)) $(addprefix random_,$(TOP_GRAD_SEEDS_$(TEST_SIZE)))
TOP_GRAD_RUNS := $(foreach b,$(TOP_BUILDS),$(addprefix top-grad-run/$(b)/,$(call TOP_GRAD_SHARE,$(b))))

.PHONY: test-top-grad
test-top-grad:
	@echo "top-grad: running $(words $(TOP_GRAD_RUNS)) cases, $(TEST_SIZE) size, $(TOP_DIRECTED_JOBS) at a time"
	@$(MAKE) --no-print-directory -j$(TOP_DIRECTED_JOBS) $(addprefix top-grad-build/,$(TOP_BUILDS))
	@failed=""; \
	for run in $(patsubst top-grad-run/%,%,$(TOP_GRAD_RUNS)); do \
	  if ! grep -q '^PASS' $(TOP_GRAD_BUILD)/$$run/result 2>/dev/null; then failed="$$failed $$run"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL top-grad:$$failed"; exit 1; fi; \
	echo "PASS top-grad"

# Generate each build's cases in one generator process, then run them on the shared tb_top build
.PHONY: $(addprefix top-grad-build/,$(TOP_BUILDS))
$(addprefix top-grad-build/,$(TOP_BUILDS)): top-grad-build/%:
	@mkdir -p $(TOP_GRAD_BUILD)/$*
	@rm -rf $(addprefix $(TOP_GRAD_BUILD)/$*/,$(call TOP_GRAD_SHARE,$*))
	@for run in $(call TOP_GRAD_SHARE,$*); do \
	  case $$run in random_*) gen="--random $${run#random_} --backward";; *) gen="--case dv/tests/cases/$$run.json";; esac; \
	  echo "$$gen --build $* --out $(TOP_GRAD_BUILD)/$*/$$run"; \
	done > $(TOP_GRAD_BUILD)/$*/cases.txt
	@echo "top-grad: generating $(words $(call TOP_GRAD_SHARE,$*)) cases, $* build"
	@$(PYTHON) dv/model/fsh_gen.py --batch $(TOP_GRAD_BUILD)/$*/cases.txt \
	  > $(TOP_GRAD_BUILD)/$*/gen.log 2>&1; tail -n 1 $(TOP_GRAD_BUILD)/$*/gen.log
	@$(MAKE) --no-print-directory top-build/$*
	@$(MAKE) --no-print-directory $(filter top-grad-run/$*/%,$(TOP_GRAD_RUNS))

.PHONY: $(TOP_GRAD_RUNS)
$(TOP_GRAD_RUNS): top-grad-run/%:
	@echo "top-grad: $*: running"
	@$(call top_run_case,$(TOP_GRAD_BUILD)/$*,$(TOP_BUILD)/$(firstword $(subst /, ,$*)),$(lastword $(subst /, ,$*)),top-grad: $*,1)
