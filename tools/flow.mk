# ============================================================================
# tools/flow.mk
# Commands of the team's simulator, synthesis and equivalence tools
# ============================================================================

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------

SIM_CMD      ?= poppy sim
SIM_THREADS  ?= 1

# $(call sim_run,FILELIST,TOP,SEED,LOG,EXTRA)
# Compiles and runs in four states with assertions on. Exit status 1 on
# $error, $fatal or a failed assertion.
sim_run = $(SIM_CMD) -Irtl -Idv --threads $(SIM_THREADS) --build-threads 2 \
          -f $(1) --top $(2) --seed $(3) $(5) > $(4) 2>&1

# $(call sim_compile,FILELIST,TOP,LOG) compiles and elaborates without a run
sim_compile = $(SIM_CMD) -Irtl -Idv --build-threads 2 -f $(1) --top $(2) --lint-only > $(3) 2>&1

# Random two-state start of every register of the named module
sim_random_init = --two-state=random:$(1) --two-state-module $(2)

# $(call sim_define,NAME) defines a macro for the compile
sim_define = +define+$(1)

# ----------------------------------------------------------------------------
# Synthesis read of the whole design (elab)
# ----------------------------------------------------------------------------

ELAB_CMD     ?= gatesyn lint

# Warnings that fail elab and synthesis: a read of an array that can pass
# its end (SV-276) and a function that reads module signals other than its
# arguments (SV-222). Each gives logic that differs between simulation and
# the netlist.
GATESYN_FATAL_WARNINGS := SV-276|SV-222

# $(call gatesyn_warning_check,LOG,STEP) lists every such warning of LOG
# and fails when there is one.
gatesyn_warning_check = { \
  if grep -E "Warning: \[($(GATESYN_FATAL_WARNINGS))\]" $(1); then \
    echo "FAIL $(2): $$(grep -cE "Warning: \[($(GATESYN_FATAL_WARNINGS))\]" $(1)) warnings of kinds $(GATESYN_FATAL_WARNINGS) (listed above)"; \
    false; \
  fi; }

# $(call elab_run,TOP,FILELIST,LOG)
# The chip rules refuse latches, combinational loops, undriven and multiply
# driven nets. The macro simulation models are read as trusted cells.
ELAB_MACROS  := $(wildcard dv/macros/*.sv)
elab_run = $(ELAB_CMD) --top $(1) --rules chip --no-latches -I rtl \
           $(addprefix --ours ,$(ELAB_MACROS)) -f $(2) > $(3) 2>&1 && \
           $(call gatesyn_warning_check,$(3),elab)

# ----------------------------------------------------------------------------
# Presence check
# ----------------------------------------------------------------------------

# A missing tool fails the run instead of skipping a step.
.PHONY: check-tools
check-tools:
	@for command in poppy gatesyn; do \
	  command -v $$command > /dev/null || { echo "missing tool: $$command"; exit 1; }; \
	done
