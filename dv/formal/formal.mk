# ============================================================================
# formal.mk
# Proof runs at the reduced sizes
# ============================================================================

# Each entry is <sby file>:<task>. Every run is kept, failing or not, and the
# target fails unless all of them pass.
FORMAL_RUNS    ?= ftq:prove bpu:prove align:kept_bmc
FORMAL_TIMEOUT ?= 3600
FORMAL_DIR     := $(BUILD)/formal

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for run in $(FORMAL_RUNS); do \
	  name=$${run%%:*}; task=$${run##*:}; \
	  log=$(FORMAL_DIR)/$$name-$$task.log; \
	  start=$$(date +%s); \
	  TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$name-$$task \
	    dv/formal/$$name.sby $$task > $$log 2>&1; \
	  code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$code -eq 0 ] && grep -q 'DONE (PASS' $$log; then \
	    echo "PASS formal $$name $$task ($$seconds s)"; \
	  else \
	    echo "FAIL formal $$name $$task ($$seconds s, see $$log)"; \
	    grep -E 'failed assertion|DONE|ERROR' $$log | tail -5; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Concurrent properties in the simulator
# ----------------------------------------------------------------------------

# The predictor unit test with the predictor properties bound in, and the
# top-level tests with the FTQ and predictor properties bound in. A run
# fails on any property or assumption report. A top-level test in the known
# failures may fail its own checks, but not a property.
FORMAL_SIM_DIR := $(BUILD)/formal-sim

.PHONY: formal-sim
formal-sim: programs check-tools
	@mkdir -p $(FORMAL_SIM_DIR)
	@status=0; \
	for seed in $$(cat dv/unit/bpu/seeds); do \
	  log=$(FORMAL_SIM_DIR)/bpu-seed$$seed.log; \
	  if $(call sim_run,dv/formal/bpu_sim.f,tb_bpu,$$seed,$$log,-Idv/formal) \
	     && grep -q "TEST PASSED" $$log && ! grep -q "property .* failed" $$log; then \
	    echo "PASS formal-sim bpu seed $$seed"; \
	  else \
	    echo "FAIL formal-sim bpu seed $$seed (see $$log)"; status=1; \
	  fi; \
	done; \
	for entry in $(TOP_TESTS); do \
	  test=$${entry%%:*}; program=$${entry##*:}; log=$(FORMAL_SIM_DIR)/$$test.log; \
	  $(call sim_run,dv/formal/top_sim.f,tb_top,$(SEED),$$log,-Idv/formal +test=$$test \
	    +program=$(PROGRAM_DIR)/$$program +seed=$(SEED) $(call sim_random_init,$(SEED),flu_top)); \
	  if grep -q -E "(property|assumption) .* failed" $$log; then \
	    echo "FAIL formal-sim top $$test (see $$log)"; status=1; \
	  elif grep -q "^TEST PASSED" $$log; then \
	    echo "PASS formal-sim top $$test"; \
	  elif echo " $(KNOWN_FAILURES) " | grep -q " $$test "; then \
	    echo "PASS formal-sim top $$test (known failure of the test, no property failed)"; \
	  else \
	    echo "FAIL formal-sim top $$test (see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status
