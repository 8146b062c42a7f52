# Hold check of the port budgets in syn/constraints.sdc on a few ASAP7 cells

# It reads the ASAP7 libraries of the flow scripts, so it runs with the layout
# checks (make pnr-check) and not with the test groups of CI

STA             ?= sta
SDC_BUILD       := $(BUILD)/sdc
SDC_CONSTRAINTS ?= syn/constraints.sdc
SDC_NETLIST     := dv/sdc/fsh_sdc_hold.v

.PHONY: test-sdc
test-sdc:
	@command -v $(STA) > /dev/null || { echo "FAIL sdc: OpenSTA ($(STA)) not found"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "FAIL sdc: FLOW_HOME is not set"; exit 1; }
	@test -d "$(FLOW_HOME)/platforms/asap7/lib/NLDM" || \
	  { echo "FAIL sdc: no ASAP7 libraries in $(FLOW_HOME)/platforms/asap7/lib/NLDM"; exit 1; }
	@mkdir -p $(SDC_BUILD) && rm -f $(SDC_BUILD)/written.sdc $(SDC_BUILD)/sta.rc
	@echo "sdc: timing $(SDC_CONSTRAINTS) on $(SDC_NETLIST) at the fast corner"
	@{ FSH_SDC_CONSTRAINTS=$(SDC_CONSTRAINTS) FSH_SDC_NETLIST=$(SDC_NETLIST) FSH_SDC_OUT=$(SDC_BUILD) \
	   timeout 120 $(STA) -no_init -no_splash -exit dv/sdc/sdc_hold.tcl; \
	   echo $$? > $(SDC_BUILD)/sta.rc; } 2>&1 | tee $(SDC_BUILD)/sta.log
	@if [ "$$(cat $(SDC_BUILD)/sta.rc)" != 0 ] || ! grep -q '^sdc: all checks passed$$' $(SDC_BUILD)/sta.log; then \
	  echo "FAIL sdc (exit $$(cat $(SDC_BUILD)/sta.rc))"; exit 1; fi
	@echo "PASS sdc"
