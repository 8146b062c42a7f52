# Code and functional coverage

COVERAGE       ?= 0
COV_DIR        := $(BUILD)/cov
COV_DAT_DIR    := $(COV_DIR)/dat
COV_EXCLUSIONS := dv/cov/exclusions.tsv
COV_PLAN       := doc/verification.rst
COV_MIN        := 90

# Builds of tb_top that are instrumented in a coverage run. A build left out
# runs plain, and so do the measurements on it.
COV_TOP_BUILDS ?= $(TOP_BUILDS)
COV_TOP_PLAIN   = $(filter-out $(COV_TOP_BUILDS),$(TOP_BUILDS))
COV_MEASURE     = $(if $(filter default,$(COV_TOP_PLAIN)),measure-gather measure-overlap) \
                  $(if $(filter small,$(COV_TOP_PLAIN)),measure-hot)

VLT_FLAGS_PLAIN := $(VLT_FLAGS)
VLT_RUN_PLAIN   := $(VLT_RUN)

# Give every run its own coverage file, named after the make target that
# runs it. mktemp creates the file empty, so a run that never reaches its
# end leaves an empty file, which the report rejects. VLT_RUN becomes a
# recursive variable here, so that $@ is the target of the recipe using it.
ifeq ($(COVERAGE),1)
VLT_FLAGS += --coverage-line --coverage-user
VLT_RUN    = $(VLT_RUN_PLAIN) +verilator+coverage+file+$$(mkdir -p $(COV_DAT_DIR) && \
             mktemp --suffix=.dat $(COV_DAT_DIR)/$(subst /,-,$@).XXXXXX)

# Keep the top level on the macro models plain, because it needs a tb_top of its
# own and runs the same jobs as the instrumented default build.
$(addprefix top-build/,$(COV_TOP_PLAIN)) $(COV_MEASURE) test-top-macros: VLT_FLAGS := $(VLT_FLAGS_PLAIN)
$(addprefix top-directed-run/,$(addsuffix /%,$(COV_TOP_PLAIN))): VLT_RUN = $(VLT_RUN_PLAIN)
$(COV_MEASURE) test-top-macros: VLT_RUN = $(VLT_RUN_PLAIN)
endif

# Rebuild the testbenches kept as file targets when the Verilator flags change
VLT_FLAGS_STAMP := $(BUILD)/vlt_flags.txt

.PHONY: vlt-flags
$(VLT_FLAGS_STAMP): vlt-flags
	@mkdir -p $(@D)
	@echo '$(VLT_FLAGS)' | cmp -s - $@ || echo '$(VLT_FLAGS)' > $@

$(FP_SIM) $(IDX_SIM) $(IDX_RSIM): $(VLT_FLAGS_STAMP)

.PHONY: coverage coverage-report coverage-clean

# Run every test group with coverage, then report even when a test failed
coverage: coverage-clean
	@echo "coverage: running the test groups with coverage builds"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory test COVERAGE=1; test_rc=$$?; \
	echo "coverage: test groups took $$(( $$(date +%s) - start )) s, exit $$test_rc"; \
	$(MAKE) --no-print-directory coverage-report; report_rc=$$?; \
	if [ $$test_rc != 0 ]; then echo "coverage: FAIL, a test group failed"; exit 1; fi; \
	exit $$report_rc

coverage-clean:
	@rm -rf $(COV_DAT_DIR) $(COV_DIR)/merged.dat $(COV_DIR)/report.txt

coverage-report:
	@mkdir -p $(COV_DIR)
	@$(PYTHON) dv/cov/cov_report.py --dat-dir $(COV_DAT_DIR) --out $(COV_DIR) \
	  --exclusions $(COV_EXCLUSIONS) --plan $(COV_PLAN) --min $(COV_MIN) \
	  --known-fail "$(KNOWN_FAIL)"
