# Synthesis and layout with the OpenROAD flow
REPO_ROOT := $(abspath ..)
BUILD     ?= $(REPO_ROOT)/build/syn
FLOW      := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO_ROOT)/syn/config.mk \
             REPO_ROOT=$(REPO_ROOT) NUM_CORES=$(shell nproc)

.PHONY: synth pnr

# Synthesize both tops and time the netlists after floorplan
synth:
	@test -n "$(FLOW_HOME)" || { echo "syn: FLOW_HOME is not set"; exit 1; }
	for top in rbh_top_st rbh_top_smt2; do \
	  mkdir -p $(BUILD)/$$top && cd $(BUILD)/$$top && \
	  $(FLOW) TOP=$$top WORK_HOME=$(BUILD)/$$top floorplan || exit 1; \
	done

# Full layout of both tops
pnr:
	@test -n "$(FLOW_HOME)" || { echo "syn: FLOW_HOME is not set"; exit 1; }
	for top in rbh_top_st rbh_top_smt2; do \
	  mkdir -p $(BUILD)/$$top && cd $(BUILD)/$$top && \
	  $(FLOW) TOP=$$top WORK_HOME=$(BUILD)/$$top finish || exit 1; \
	done
