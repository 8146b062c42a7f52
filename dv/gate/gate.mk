# Netlist simulation of one laid-out unit

GATE_RUN      ?= rob_bagq
GATE_DESIGN    = $(PNR_DESIGN_$(GATE_RUN))
GATE_STAGE    ?= 6_final
GATE_NETLIST  ?= $(PNR_WORK)/results/asap7/$(GATE_DESIGN)/$(GATE_RUN)/$(GATE_STAGE).v
GATE_BUILD    ?= default
GATE_WORK      = $(abspath $(BUILD))/gate/$(GATE_RUN)
GATE_TIMEOUT  ?= 3600
IVERILOG      ?= iverilog
VVP           ?= vvp

# PDK cell models. Verilator takes the sequential cells from dv/gate instead.
GATE_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_CELLS_VLT = $(filter-out $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_%,$(GATE_CELLS)) dv/gate/asap7_seq.v

# Models of the RAM macros the netlist instantiates
GATE_MACROS    = $(foreach m,$(basename $(notdir $(wildcard dv/macros/fake*.sv))),\
                   $(if $(shell grep -qw $(m) $(GATE_NETLIST) 2>/dev/null && echo y),dv/macros/$(m).sv))

.PHONY: gate gate-reset gate-top gate-top-run gate-netlist

gate: gate-reset gate-top

gate-netlist:
	@test -n "$(GATE_DESIGN)" || { echo "gate: no layout run named $(GATE_RUN)"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate: FAIL, no netlist $(GATE_NETLIST)"; exit 1; }
	@echo "gate: $(GATE_DESIGN) netlist $(GATE_NETLIST)$(if $(strip $(GATE_MACROS)), with models $(strip $(GATE_MACROS)))"

# Leave reset from unknown state with every control output known
gate-reset: gate-netlist
	@test -f dv/gate/tb_reset_$(GATE_RUN).sv || { echo "gate-reset: FAIL, no testbench for $(GATE_RUN)"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "gate-reset: compiling with Icarus"
	@$(IVERILOG) -g2012 -I dv/gate -o $(GATE_WORK)/reset.vvp rtl/fsh_pkg.sv dv/gate/tb_reset_$(GATE_RUN).sv \
	  $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) > $(GATE_WORK)/reset_build.log 2>&1 || \
	  { cat $(GATE_WORK)/reset_build.log; echo "gate-reset: FAIL, build"; exit 1; }
	@echo "gate-reset: running"
	@timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_WORK)/reset.vvp | tee $(GATE_WORK)/reset.log
	@grep -q '^PASS gate reset' $(GATE_WORK)/reset.log || { echo "gate-reset: FAIL"; exit 1; }

# First top-level job with the unit replaced by its netlist. The bound
# checker of the unit drops out with its RTL file.
gate-top: gate-netlist
	@mkdir -p $(GATE_WORK)/top
	@{ grep -vx 'rtl/$(GATE_DESIGN).sv' rtl/fsh.f; echo $(GATE_NETLIST); \
	   printf '%s\n' $(GATE_MACROS) $(GATE_CELLS_VLT); } > $(GATE_WORK)/top/fsh.f
	@$(MAKE) --no-print-directory gate-top-run TOP_FILELIST=$(GATE_WORK)/top/fsh.f

gate-top-run:
	@echo "gate-top: building tb_top with the $(GATE_DESIGN) netlist, $(GATE_BUILD) build"
	@$(call top_verilate,$(GATE_WORK)/top,$(GATE_BUILD))
	@test "$$(cat $(GATE_WORK)/top/build.rc)" = 0 || { tail -n 30 $(GATE_WORK)/top/build.log; \
	  echo "gate-top: FAIL, build, see $(GATE_WORK)/top/build.log"; exit 1; }
	@echo "gate-top: generating first_fp32_f2"
	@$(PYTHON) dv/model/fsh_gen.py --case dv/tests/cases/first_fp32_f2.json --build $(GATE_BUILD) \
	  --out $(GATE_WORK)/top/first_fp32_f2
	@echo "gate-top: running first_fp32_f2"
	@{ timeout $(GATE_TIMEOUT) $(GATE_WORK)/top/obj/tb_top $(VLT_RUN) +verilator+seed+1 \
	    +case=$(GATE_WORK)/top/first_fp32_f2; echo $$? > $(GATE_WORK)/top/run.rc; } 2>&1 | \
	  tee $(GATE_WORK)/top/run.log
	@test "$$(cat $(GATE_WORK)/top/run.rc)" = 0 && grep -q '^PASS top' $(GATE_WORK)/top/run.log || \
	  { echo "gate-top: FAIL, see $(GATE_WORK)/top/run.log"; exit 1; }
	@echo "gate-top: PASS"
