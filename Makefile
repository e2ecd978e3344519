# Ribadeo-HTM build and test

BUILD      ?= build
TOPS       := rbh_top_st rbh_top_smt2
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= 2

VFLAGS     := -Wall -Irtl/include
SIMFLAGS   := --binary --timing --assert -Wall -Wno-fatal -Irtl/include \
              --x-initial unique --x-assign unique -j $(JOBS)
UNITS      := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: all lint test elab unit top model synth pnr clean

all: lint test elab

# Lint every shipped top with Verilator and slang
lint:
	@for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only $(VFLAGS) -f rtl/$$top.f --top-module $$top || exit 1; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -q -Irtl/include -f rtl/$$top.f --top $$top || exit 1; \
	done
	@echo "lint: clean"

# Run unit testbenches, then top-level suites
test: unit top

unit:
	@mkdir -p $(BUILD)/unit
	@fail=0; for unit in $(UNITS); do \
	  echo "unit: build $$unit"; \
	  $(VERILATOR) $(SIMFLAGS) -f dv/unit/$$unit/tb.f --top-module tb_$$unit \
	    -Mdir $(BUILD)/unit/$$unit > $(BUILD)/unit/$$unit.build.log 2>&1 \
	    || { echo "unit: $$unit build FAILED"; tail -20 $(BUILD)/unit/$$unit.build.log; fail=1; continue; }; \
	  echo "unit: run $$unit"; \
	  $(BUILD)/unit/$$unit/Vtb_$$unit +verilator+rand+reset+2 > $(BUILD)/unit/$$unit.log 2>&1; \
	  status=$$?; tail -1 $(BUILD)/unit/$$unit.log; \
	  [ $$status -eq 0 ] || { echo "unit: $$unit FAILED"; fail=1; }; \
	done; exit $$fail

top:
	@sh dv/run_suite.sh $(BUILD)/top st dv/tests/tests_st.lst
	@sh dv/run_suite.sh $(BUILD)/top smt2 dv/tests/tests_smt2.lst

# Elaborate every top in Yosys and check for latches, loops and bad nets
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS); do \
	  echo "elab: $$top"; \
	  TOP=$$top $(YOSYS) -q -l $(BUILD)/elab/$$top.log -c syn/elab.tcl || exit 1; \
	done
	@echo "elab: clean"

# Protocol models (outside CI)
model:
	$(MAKE) -C model

# Synthesis and layout (outside CI)
synth pnr:
	$(MAKE) -C syn $@

clean:
	rm -rf $(BUILD)
