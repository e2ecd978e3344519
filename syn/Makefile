# Synthesis and layout with the OpenROAD flow
REPO_ROOT := $(abspath ..)
BUILD     ?= $(REPO_ROOT)/build/syn
TOPS      ?= rbh_top_st rbh_top_smt2
CORES     ?= 4
FLOW      := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO_ROOT)/syn/config.mk \
             REPO_ROOT=$(REPO_ROOT) NUM_CORES=$(CORES)
CELLS     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TOP  ?= rbh_top_st

.PHONY: synth pnr gatesim check-flow

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "syn: FLOW_HOME is not set"; exit 1; }

# Synthesize each top, time the netlist and summarize the result
synth: check-flow
	@for top in $(TOPS); do \
	  echo "synth: $$top"; \
	  mkdir -p $(BUILD)/$$top && cd $(BUILD)/$$top && \
	  $(FLOW) TOP=$$top WORK_HOME=$(BUILD)/$$top synth || exit 1; \
	  $(FLOW) TOP=$$top WORK_HOME=$(BUILD)/$$top run \
	    RUN_SCRIPT=$(REPO_ROOT)/syn/report.tcl RUN_LOG_NAME_STEM=timing_summary || exit 1; \
	done

# Full layout of each top
pnr: check-flow
	@for top in $(TOPS); do \
	  echo "pnr: $$top"; \
	  mkdir -p $(BUILD)/$$top && cd $(BUILD)/$$top && \
	  $(FLOW) TOP=$$top WORK_HOME=$(BUILD)/$$top finish || exit 1; \
	done

# Simulate the synthesized netlist of one top in Icarus from an unknown state
GATE_NETLIST := $(BUILD)/$(GATE_TOP)/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
GATE_DEFINES := $(if $(filter rbh_top_smt2,$(GATE_TOP)),-DRBH_GATE_SMT2)

gatesim: check-flow
	@test -f $(GATE_NETLIST) || { echo "gatesim: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@echo "gatesim: compiling $(GATE_TOP) netlist"
	@iverilog -g2012 $(GATE_DEFINES) -I $(REPO_ROOT)/rtl/include -s tb_gate \
	  -o $(BUILD)/$(GATE_TOP)/gatesim.vvp $(REPO_ROOT)/dv/gate/tb_gate.sv \
	  $(REPO_ROOT)/dv/gate/rbh_fakeram7.v $(GATE_NETLIST) \
	  $(wildcard $(CELLS)/asap7sc7p5t_*_RVT_*.v) $(CELLS)/empty.v \
	  2> $(BUILD)/$(GATE_TOP)/gatesim_compile.log || \
	  { cat $(BUILD)/$(GATE_TOP)/gatesim_compile.log; exit 1; }
	@echo "gatesim: running"
	@vvp -n $(BUILD)/$(GATE_TOP)/gatesim.vvp | tee $(BUILD)/$(GATE_TOP)/gatesim.log
	@grep -q "^[0-9]* passed, 0 failed$$" $(BUILD)/$(GATE_TOP)/gatesim.log
