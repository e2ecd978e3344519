# Ribadeo-HTM protocol models

BUILD   ?= ../build/model
MODELS  := rbh_msg rbh_msg_two_lines rbh_pipe rbh_pipe2 rbh_pipe3 rbh_pipe4
THREADS ?= 4
LIMIT   := 300
FULL_LIMIT ?= 10800
BOUND   ?= 13

RUMUR_FLAGS := --threads $(THREADS)
CFLAGS      := -std=c11 -O2 -mcx16

.PHONY: all full bounded install clean FORCE

all: $(MODELS:%=$(BUILD)/%.pass)

# One line without shortcuts, then two lines, far past the limit of all
full: $(BUILD)/rbh_msg_one_line.pass $(BUILD)/rbh_msg_two_caches.pass $(BUILD)/rbh_msg_full.pass

$(BUILD)/rbh_msg_full.pass: LIMIT := $(FULL_LIMIT)
$(BUILD)/rbh_msg_two_caches.pass: LIMIT := 1800
$(BUILD)/rbh_msg_one_line.pass: LIMIT := 1800

# Three caches and two lines to BOUND steps. The liveness property is
# removed, because every state at the bound would fail it.
bounded: $(BUILD)/rbh_msg_bounded.pass

$(BUILD)/rbh_msg_bounded.pass: LIMIT := $(FULL_LIMIT)
$(BUILD)/rbh_msg_bounded.c: RUMUR_FLAGS += --bound $(BOUND)

# Install rumur when it is missing
install:
	@if ! command -v rumur >/dev/null; then \
		echo "model: installing rumur"; \
		if [ "$$(id -u)" = 0 ]; then apt-get install -y rumur; \
		else sudo apt-get install -y rumur; fi; \
	fi

$(BUILD)/%.c: %.m | install
	@mkdir -p $(BUILD)
	@echo "model: generating $@"
	rumur $(RUMUR_FLAGS) --output $@ $<

# Derive the other pipeline runs by setting CONFIG
$(BUILD)/rbh_pipe%.m: rbh_pipe.m
	@mkdir -p $(BUILD)
	@echo "model: deriving $@ (CONFIG $*)"
	sed 's/^  CONFIG: 1;/  CONFIG: $*;/' $< > $@
	@grep -q '^  CONFIG: $*;' $@ || { echo "model: CONFIG not set in $@"; rm -f $@; exit 1; }

# Derive the one-line message model without shortcuts
$(BUILD)/rbh_msg_one_line.m: rbh_msg.m
	@mkdir -p $(BUILD)
	@echo "model: deriving $@ (BACK_TO_BACK false)"
	sed 's/^  BACK_TO_BACK: true;/  BACK_TO_BACK: false;/' $< > $@
	@grep -q '^  BACK_TO_BACK: false;' $@ || { echo "model: BACK_TO_BACK not cleared in $@"; rm -f $@; exit 1; }

# Derive the two-line message model
$(BUILD)/rbh_msg_full.m: rbh_msg.m
	@mkdir -p $(BUILD)
	@echo "model: deriving $@ (TWO_LINES true)"
	sed 's/^  TWO_LINES: false;/  TWO_LINES: true;/' $< > $@
	@grep -q '^  TWO_LINES: true;' $@ || { echo "model: TWO_LINES not set in $@"; rm -f $@; exit 1; }

# Derive the cut-down two-line run of make model
$(BUILD)/rbh_msg_two_lines.m: $(BUILD)/rbh_msg_full.m
	@echo "model: deriving $@ (CUT_DOWN true)"
	sed 's/^  CUT_DOWN: false;/  CUT_DOWN: true;/' $< > $@
	@grep -q '^  CUT_DOWN: true;' $@ || { echo "model: CUT_DOWN not set in $@"; rm -f $@; exit 1; }

# Derive the two-line run at two caches, which finishes
$(BUILD)/rbh_msg_two_caches.m: $(BUILD)/rbh_msg_full.m
	@echo "model: deriving $@ (CACHES 2)"
	sed 's/^  CACHES: 3;/  CACHES: 2;/' $< > $@
	@grep -q '^  CACHES: 2;' $@ || { echo "model: CACHES not set in $@"; rm -f $@; exit 1; }

$(BUILD)/rbh_msg_bounded.m: $(BUILD)/rbh_msg_full.m FORCE
	@echo "model: deriving $@ (no liveness, bound $(BOUND))"
	sed '/^liveness/,$$d' $< > $@
	@! grep -q '^liveness' $@ || { echo "model: liveness left in $@"; rm -f $@; exit 1; }

$(BUILD)/%.c: $(BUILD)/%.m | install
	@echo "model: generating $@"
	rumur $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	@echo "model: compiling $@"
	cc $(CFLAGS) -o $@ $< -lpthread

# Run each checker under the time limit and keep its log
$(BUILD)/%.pass: $(BUILD)/% FORCE
	@echo "model: checking $* (limit $(LIMIT) s, log $(BUILD)/$*.log)"
	@start=$$(date +%s); \
	timeout $(LIMIT) stdbuf -oL $< > $(BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	grep -A3 "State Space Explored" $(BUILD)/$*.log | sed -n '3p'; \
	echo "model: $* took $$((end - start)) s"; \
	if [ $$rc = 124 ]; then \
		grep "states explored in" $(BUILD)/$*.log | tail -$(THREADS); \
		echo "model: $* ran past $(LIMIT) s"; exit 1; \
	fi; \
	if [ $$rc != 0 ] || ! grep -q "No error found" $(BUILD)/$*.log; then \
		grep -v "states explored in" $(BUILD)/$*.log | tail -40; \
		echo "model: $* FAILED"; exit 1; \
	fi; \
	echo "model: $* passed"; touch $@

clean:
	rm -rf $(BUILD)

FORCE:
