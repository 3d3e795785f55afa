# ============================================================================
# Makefile
# Lint, test and elaboration targets of Fluela-IFU
# ============================================================================

SHELL        := /bin/bash
.SHELLFLAGS  := -o pipefail -c
BUILD        ?= build
SEED         ?= 1
.DEFAULT_GOAL := all

include tools/flow.mk
include dv/top/top.mk
-include dv/murphi/model.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk
-include tools/synth.mk
-include tools/pnr.mk

RTL_FILES    := rtl/flu.f
MACRO_MODELS := $(wildcard dv/macros/*.sv)
UNITS        := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: all lint test elab model clean
all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: $(BUILD)/lint/verilator.ok $(BUILD)/lint/slang.ok

$(BUILD)/lint/verilator.ok: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f) rtl/lint.vlt
	@mkdir -p $(@D)
	verilator --lint-only -Wall -Irtl rtl/lint.vlt $(MACRO_MODELS) -f $(RTL_FILES) --top-module flu_top
	@touch $@

$(BUILD)/lint/slang.ok: $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)
	@mkdir -p $(@D)
	slang -Irtl --top flu_top $(MACRO_MODELS) -f $(RTL_FILES)
	@touch $@

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

UNIT_TARGETS := $(addprefix unit-,$(UNITS))

test: $(UNIT_TARGETS) top-tests

# Each unit testbench directory holds tb_<unit>.sv and files.f, and an
# optional seeds file. A run passes only if the simulator exits 0 and the
# log ends with the testbench's pass line.
unit-%: check-tools
	@mkdir -p $(BUILD)/unit/$*
	@seeds="$(or $(UNIT_SEEDS),$$(cat dv/unit/$*/seeds 2>/dev/null || echo $(SEED)))"; \
	for seed in $$seeds; do \
	  log=$(BUILD)/unit/$*/seed$$seed.log; \
	  if $(call sim_run,dv/unit/$*/files.f,tb_$*,$$seed,$$log) && grep -q "TEST PASSED" $$log; then \
	    echo "PASS unit $* seed $$seed"; \
	  else \
	    echo "FAIL unit $* seed $$seed (see $$log)"; tail -20 $$log; exit 1; \
	  fi; \
	done

# Compile only, used by the mutant runs to tell a build error from a kill
compile-unit-%: check-tools
	@mkdir -p $(BUILD)/unit/$*
	@$(call sim_compile,dv/unit/$*/files.f,tb_$*,$(BUILD)/unit/$*/compile.log) || \
	  { echo "BUILD ERROR unit $*"; tail -5 $(BUILD)/unit/$*/compile.log; exit 1; }

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------

.PHONY: mutants
mutants:
	dv/mutants/run.sh

# ----------------------------------------------------------------------------
# Elaboration by synthesis
# ----------------------------------------------------------------------------

elab: check-tools
	@mkdir -p $(BUILD)/elab
	$(call elab_run,flu_top,$(RTL_FILES),$(BUILD)/elab/elab.log) || { cat $(BUILD)/elab/elab.log; exit 1; }
	@echo "PASS elab"

clean:
	rm -rf $(BUILD)
