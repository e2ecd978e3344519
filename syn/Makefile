# Synthesis and layout with the OpenROAD flow
REPO_ROOT := $(abspath ..)
BUILD     ?= $(REPO_ROOT)/build/syn
TOPS      ?= rbh_top_st rbh_top_smt2
CORES     ?= 4
FLOW      := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO_ROOT)/syn/config.mk \
             REPO_ROOT=$(REPO_ROOT) NUM_CORES=$(CORES)
CELLS     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TOP  ?= rbh_top_st

.PHONY: synth pnr gatesim gatesim-top check-flow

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

# Lay out each unit of each top, then report and check it
# A unit without a hart count is the same design in both tops, so it is laid
# out once, with the first top named.
UNITS     ?= rbh_stpipe rbh_st_smb rbh_wbuf rbh_mshr rbh_arrays_bank rbh_arrays_tag \
             rbh_sig rbh_snoop rbh_ldpipe rbh_coh rbh_csr rbh_txctl rbh_victim
ONCE_UNITS := rbh_arrays_bank
FIRST_TOP  := $(firstword $(TOPS))

pnr: check-flow
	@status=0; for top in $(TOPS); do for unit in $(UNITS); do \
	  work=$(BUILD)/$$top-$$unit; \
	  case " $(ONCE_UNITS) " in *" $$unit "*) \
	    if [ $$top != $(FIRST_TOP) ]; then \
	      echo "pnr: $$unit of $$top is the same design as in $(FIRST_TOP), skipped"; \
	      continue; \
	    fi ;; \
	  esac; \
	  echo "pnr: $$unit of $$top in $$work"; \
	  start=$$(date +%s); \
	  mkdir -p $$work && cd $$work && \
	  $(FLOW) TOP=$$top UNIT=$$unit WORK_HOME=$$work finish && \
	  echo "pnr: $$unit of $$top flow took $$(( ($$(date +%s) - start) / 60 )) min" && \
	  $(FLOW) TOP=$$top UNIT=$$unit WORK_HOME=$$work run \
	    RUN_SCRIPT=$(REPO_ROOT)/syn/layout_report.tcl RUN_LOG_NAME_STEM=layout_report && \
	  python3 $(REPO_ROOT)/syn/check_layout.py $$work $$unit || status=1; \
	done; done; exit $$status

# Simulate the full-size netlist of each top from make synth
gatesim: check-flow
	@status=0; for top in $(TOPS); do \
	  $(MAKE) -C $(REPO_ROOT)/syn gatesim-top GATE_TOP=$$top || status=1; \
	done; exit $$status

# Simulate the synthesized netlist of one top in Icarus from an unknown state
GATE_WORK    ?= $(BUILD)/$(GATE_TOP)
GATE_NETLIST := $(GATE_WORK)/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
GATE_DEFINES := $(if $(filter rbh_top_smt2,$(GATE_TOP)),-DRBH_GATE_SMT2)

gatesim-top: check-flow
	@test -f $(GATE_NETLIST) || { echo "gatesim: no netlist $(GATE_NETLIST), run make synth"; exit 1; }
	@echo "gatesim: compiling $(GATE_NETLIST)"
	@iverilog -g2012 $(GATE_DEFINES) -I $(REPO_ROOT)/rtl/include -s tb_gate \
	  -o $(GATE_WORK)/gatesim.vvp $(REPO_ROOT)/dv/gate/tb_gate.sv \
	  $(REPO_ROOT)/dv/gate/rbh_fakeram7.v $(GATE_NETLIST) \
	  $(wildcard $(CELLS)/asap7sc7p5t_*_RVT_*.v) $(CELLS)/empty.v \
	  2> $(GATE_WORK)/gatesim_compile.log || \
	  { cat $(GATE_WORK)/gatesim_compile.log; exit 1; }
	@echo "gatesim: running"
	@vvp -n $(GATE_WORK)/gatesim.vvp | tee $(GATE_WORK)/gatesim.log
	@grep -q "^[0-9]* passed, 0 failed$$" $(GATE_WORK)/gatesim.log
