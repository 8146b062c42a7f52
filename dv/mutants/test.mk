# Mutant support: one top-level case on one build, equivalence proofs of surviving rows

# Extra Verilator options of the mutant runs, empty in every other run
MUTANT_VLT_FLAGS ?=
VLT_FLAGS += $(MUTANT_VLT_FLAGS)

# Build tb_top for one build and run one case, test-top-case/BUILD/CASE. The mutant rows
# that only a top-level case kills use it, so each run builds one testbench.
TOP_CASE_BUILD := $(BUILD)/top-case

test-top-case/%:
	@mkdir -p $(TOP_CASE_BUILD)/$(word 1,$(subst /, ,$*))
	@echo "top-case: building tb_top, $(word 1,$(subst /, ,$*)) build"
	@$(call top_verilate,$(TOP_CASE_BUILD)/$(word 1,$(subst /, ,$*)),$(word 1,$(subst /, ,$*)))
	@if [ "$$(cat $(TOP_CASE_BUILD)/$(word 1,$(subst /, ,$*))/build.rc)" != 0 ]; then \
	  tail -n 30 $(TOP_CASE_BUILD)/$(word 1,$(subst /, ,$*))/build.log; \
	  echo "FAIL top-case: $(word 1,$(subst /, ,$*)) build failed"; exit 1; fi
	@$(call top_run_case,$(TOP_CASE_BUILD)/$*,$(TOP_CASE_BUILD)/$(word 1,$(subst /, ,$*)),$(word 2,$(subst /, ,$*)),top-case: $*)
	@grep -q '^PASS' $(TOP_CASE_BUILD)/$*/result

# Rows listed as equivalent in survivors.tsv, proved with eqy on every tested build
EQUIV_ROWS   := m24 m28 m38
EQUIV_BUILDS  = default small mid formal
EQUIV_PARAMS_default = $(patsubst -G%,%,$(BUILD_default))
EQUIV_PARAMS_small   = $(patsubst -G%,%,$(BUILD_small))
EQUIV_PARAMS_mid     = $(patsubst -G%,%,$(BUILD_mid))
EQUIV_PARAMS_formal  = $(patsubst -G%,%,$(FML_SIM_GEN_n2))
EQUIV_JOBS   ?= 2

.PHONY: mutants-equiv
mutants-equiv:
	@EQUIV_JOBS=$(EQUIV_JOBS) BUILD=$(BUILD) \
	  EQUIV_BUILDS='$(foreach b,$(EQUIV_BUILDS),$(b) $(EQUIV_PARAMS_$(b));)' \
	  dv/mutants/equiv.sh $(EQUIV_ROWS)
