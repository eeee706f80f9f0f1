# ============================================================================
# Makefile : lint, elaboration and regression
# ============================================================================

BUILDS          := large small
TOP             := lnt_prach_top
STREAMS_large   := 16
STREAMS_small   := 4
FILELIST_large  := rtl/lnt_prach_large.f
FILELIST_small  := rtl/lnt_prach_small.f

VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_FLAGS       := -Werror
BUILD_DIR         := build
JOBS              ?= $(shell nproc)
TESTS             ?= *

LINT_TARGETS := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

.PHONY: all lint elab test clean $(LINT_TARGETS) $(ELAB_TARGETS)

all: lint elab test

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	verilator --lint-only -Wall --quiet-stats $(VERILATOR_WAIVERS) -f $(FILELIST_$*) \
	  --top-module $(TOP) -GNUM_STREAMS=$(STREAMS_$*)
	slang $(SLANG_FLAGS) -f $(FILELIST_$*) --top $(TOP) -G NUM_STREAMS=$(STREAMS_$*) \
	  > $(BUILD_DIR)/lint/$*.slang.log || { cat $(BUILD_DIR)/lint/$*.slang.log; exit 1; }
	@echo "lint $*: PASS (verilator, slang)"

$(LINT_TARGETS): | $(BUILD_DIR)/lint

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

# Latches are allowed only in the clock gate model, which keeps its own module
# name because read_slang runs with --keep-hierarchy. read_slang gives a
# variable that is never assigned a constant x driver, which check does not
# report, so that case is left to the Verilator UNDRIVEN warning in lint.
ELAB_SCRIPT = \
  read_slang -DSYNTHESIS --keep-hierarchy -f $(FILELIST_$*) --top $(TOP) \
    -G NUM_STREAMS=$(STREAMS_$*); \
  hierarchy -check -top $(TOP); \
  proc; \
  select -assert-none t:$$*latch* lnt_clk_gate$$*/* %d; \
  flatten; \
  check -assert; \
  tee -q -o $(BUILD_DIR)/elab/$*.stat stat

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	yosys -q -l $(BUILD_DIR)/elab/$*.log -p '$(ELAB_SCRIPT)'
	@echo "elab $*: PASS ($$(awk '/ cells$$/ {print $$1; exit}' $(BUILD_DIR)/elab/$*.stat) cells," \
	  "latches only in lnt_clk_gate, check -assert clean)"

$(ELAB_TARGETS): | $(BUILD_DIR)/elab

# ----------------------------------------------------------------------------
# Regression
# ----------------------------------------------------------------------------

test:
	python3 dv/run_tests.py --jobs $(JOBS) --filter '$(TESTS)'

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------

$(BUILD_DIR)/lint $(BUILD_DIR)/elab:
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)
