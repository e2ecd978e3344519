# Ribadeo-HTM build and test

BUILD      ?= build
TOPS       := rbh_top_st rbh_top_smt2
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= 2
COVERAGE   ?= 1
FORMAL_RUN ?= ci

# Scale the runs to the cores that this make may use
# The test command starts one make job per core, so each target runs a
# quarter of the cores in parallel, at least one. nproc counts only the
# cores of the affinity mask, so a run under taskset scales too.
CORES      ?= $(shell nproc 2>/dev/null || echo 2)
SHARE      := $(shell c=$$(( $(CORES) / 4 )); [ $$c -lt 1 ] && c=1; [ $$c -gt 4 ] && c=4; echo $$c)
PARALLEL   ?= $(SHARE)
export MUTANT_PARALLEL ?= $(SHARE)
export FORMAL_JOBS ?= $(shell [ $(SHARE) -lt 2 ] && echo 2 || echo 3)

VFLAGS     := -Wall -Werror-USERFATAL -Irtl/include

# Size overrides past the shared definitions, which elaboration must reject
LINT_REJECT := rbh_top_st:MSHRS=32 rbh_top_st:WBUF=2 rbh_top_smt2:NUM_HARTS=3 rbh_top_smt2:WBUF=16

# Cache the compiled C++ of the Verilator builds in the build folder
# A mutant copy differs from the test build of its testbench in a few
# generated files. CCACHE_BASEDIR makes the paths inside the tree relative,
# so copies at other depths still hit.
ifneq ($(shell command -v ccache),)
export OBJCACHE          := ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    := $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_PCH_EXTSUM := 1
export CCACHE_MAXSIZE    ?= 20G
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

UNITS      := $(sort $(notdir $(wildcard dv/unit/*)))
UNIT_RUNS  := $(addprefix unit-,$(UNITS))
SUITES     := tb-st dir-smt2 dir-st tb-smt2

.PHONY: all lint test elab mutants mutants-top coverage formal unit top model model-full model-bounded soak synth pnr gatesim clean $(UNIT_RUNS) $(SUITES)

all: lint test elab

# Lint every shipped top with Verilator and slang, and check the size limits
lint:
	@for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only $(VFLAGS) -f rtl/$$top.f --top-module $$top || exit 1; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -q -Irtl/include -f rtl/$$top.f --top $$top || exit 1; \
	done
	@mkdir -p $(BUILD)/lint
	@for case in $(LINT_REJECT); do \
	  top=$${case%%:*}; size=$${case#*:}; log=$(BUILD)/lint/$$top-$$size.log; \
	  echo "lint: $$top with $$size must not elaborate"; \
	  if $(VERILATOR) --lint-only $(VFLAGS) -f rtl/$$top.f --top-module $$top -G$$size > $$log 2>&1 || \
	     ! grep -q "rbh_cache: $${size%%=*} must be" $$log; then \
	    cat $$log; echo "lint: verilator did not reject $$size with its size message"; exit 1; \
	  fi; \
	  if $(SLANG) -q -Irtl/include -f rtl/$$top.f --top $$top -G $$size > $$log 2>&1 || \
	     ! grep -q "rbh_cache: $${size%%=*} must be" $$log; then \
	    cat $$log; echo "lint: slang did not reject $$size with its size message"; exit 1; \
	  fi; \
	done
	@echo "lint: clean"

# Run unit testbenches and top-level suites
# The test builds are instrumented for coverage by default, so make coverage
# reads the data of these runs instead of building again.
# Start the long top-level builds first
test: top unit

unit: $(UNIT_RUNS)

$(UNIT_RUNS): unit-%:
	@COVERAGE=$(COVERAGE) JOBS=$(JOBS) sh dv/run_unit.sh $(BUILD)/unit $*

top: $(SUITES)

tb-st tb-smt2 dir-st dir-smt2:
	@COVERAGE=$(COVERAGE) JOBS=$(JOBS) PARALLEL=$(PARALLEL) \
	  sh dv/run_suite.sh $(BUILD)/top $(subst -, ,$@)

# Elaborate every top in Yosys and check for latches, loops and bad nets
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS); do \
	  echo "elab: $$top"; \
	  TOP=$$top $(YOSYS) -q -l $(BUILD)/elab/$$top.log -c syn/elab.tcl || exit 1; \
	done
	@echo "elab: clean"

# Run the planted test bugs of the enabled units against their unit tests
# The unit builds go first, so that every mutant copy takes the objects of
# its unchanged files from the compiler cache.
mutants: unit
	@COVERAGE=$(COVERAGE) MUTANT_BUILD=$(BUILD)/mutants sh dv/mutants/run.sh

# Run the planted test bugs of the top-level table against the tests of their areas
# MUTANTS_TOP names the rows, all of them by default. MUTANTS_TOP=ci takes
# the rows that the system test kills and whose copies recompile only the
# files of their fault, and runs them on that suite alone.
MUTANTS_TOP    ?= all
MUTANTS_TOP_CI := t01 t08 t10 t11 t12 t14 t15 t18 t20 t22 t23

# Start the rows after the test builds of their suites when the same make
# runs those, so that the copies take the unchanged objects from the cache
MUTANTS_TOP_AFTER := $(if $(filter test top,$(MAKECMDGOALS)),$(if $(filter ci,$(MUTANTS_TOP)),tb-st,top))

mutants-top: | $(MUTANTS_TOP_AFTER)
	@COVERAGE=$(COVERAGE) MUTANT_BUILD=$(BUILD)/mutants-top MUTANT_TABLE=dv/mutants/mutants_top.tsv \
	  MUTANT_CCACHE=$(CCACHE_DIR) $(if $(filter ci,$(MUTANTS_TOP)),MUTANT_SUITES=tb-st) \
	  sh dv/mutants/run.sh $(if $(filter ci,$(MUTANTS_TOP)),$(MUTANTS_TOP_CI),$(MUTANTS_TOP))

# Merge the coverage of the test runs and check lines, branches and cover points
coverage: test
	@python3 dv/coverage/check.py $(BUILD)

# SymbiYosys proofs of the cache body at proof size
formal:
	@sh dv/formal/run.sh $(BUILD)/formal $(FORMAL_RUN)

# Protocol models (outside CI)
model:
	$(MAKE) -C model

# Two-line message model, which runs for hours
model-full:
	$(MAKE) -C model full

# Two-line message model at three caches to a fixed depth
model-bounded:
	$(MAKE) -C model bounded

# Long random regression of both tops (outside CI)
soak:
	@JOBS=$(JOBS) BUILD=$(BUILD) sh dv/soak.sh

# Synthesis and layout (outside CI)
synth pnr gatesim:
	$(MAKE) -C syn $@

clean:
	rm -rf $(BUILD)
