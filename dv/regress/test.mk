# Regression of seeded random jobs and the directed cases on every tested build, scored job by job.
# It is not one of the test groups. test-top runs its first three seeds without the
# scenarios (ring wrap, STOP, full queue, strays, ECC) that the regression adds

REGRESS_BUILD   := $(BUILD)/regress
REGRESS_BUILDS  ?= $(TOP_BUILDS)
REGRESS_SEEDS   ?= 1-160
REGRESS_JOBS    ?= 4
REGRESS_TIMEOUT ?= 1200
# REGRESS_BACKWARD=0 leaves the backward jobs out of the random cases
REGRESS_BACKWARD ?= 1

.PHONY: regress
regress:
	@mkdir -p $(addprefix $(REGRESS_BUILD)/,$(REGRESS_BUILDS))
	@echo "regress: building tb_top, $(REGRESS_BUILDS) builds"
	@$(MAKE) --no-print-directory -j$(REGRESS_JOBS) $(addprefix regress-build/,$(REGRESS_BUILDS))
	@$(PYTHON) dv/regress/fsh_regress.py --dir $(REGRESS_BUILD) --builds $(REGRESS_BUILDS) \
	  --seeds "$(REGRESS_SEEDS)" --parallel $(REGRESS_JOBS) --timeout $(REGRESS_TIMEOUT) --python $(PYTHON) \
	  $(if $(filter 1,$(REGRESS_BACKWARD)),--backward) $(foreach a,$(VLT_RUN),--sim-arg=$(a)) \
	  $(foreach b,$(REGRESS_BUILDS),$(addprefix --case $(b)/,$(TOP_DIRECTED_$(b)) $(TOP_GRAD_$(b)) first_fp32_f2))

regress-build/%:
	@echo "regress: building tb_top, $* build"
	@$(call top_verilate,$(REGRESS_BUILD)/$*,$*)
	@if [ "$$(cat $(REGRESS_BUILD)/$*/build.rc)" != 0 ]; then \
	  tail -n 30 $(REGRESS_BUILD)/$*/build.log; \
	  echo "regress: $* build failed, its jobs count as misses"; fi
