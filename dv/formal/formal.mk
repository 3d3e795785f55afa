# ============================================================================
# formal.mk
# Proof runs and their simulator forms
# ============================================================================

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# Each entry is <sby file>:<task>. FORMAL_JOBS runs go at once, the longest
# first. Every run is kept, failing or not, and the target fails unless all
# of them pass. A run that reaches FORMAL_TIMEOUT seconds fails.
FORMAL_RUNS    ?= align:kept_bmc icache:miss_bmc icache:stale_bmc icache:hit_bmc ftq_uc:order_bmc icache:order_bmc \
                  ftq_uc:offuc_bmc ftq:restart_bmc ftq:pc_bmc seq:bmc decode:bmc tracker:bmc ftq:progress_bmc \
                  ftq_uc:restart_prove bpu:prove ftq:final_bmc icache:ready_prove uq:lock_prove \
                  decoder:prove fusion:prove trim:prove trim:order merge:prove
FORMAL_JOBS    ?= 2
FORMAL_TIMEOUT ?= 1800
FORMAL_DIR     := $(BUILD)/formal

FORMAL_TARGETS := $(addprefix formal-run-,$(subst :,.,$(FORMAL_RUNS)))

.PHONY: formal formal-proofs $(FORMAL_TARGETS)

# The proofs and, alongside them, the same properties in the simulator
formal: programs check-tools
	@status=0; \
	$(MAKE) --no-print-directory formal-proofs & proofs=$$!; \
	$(MAKE) --no-print-directory formal-sim || status=1; \
	wait $$proofs || status=1; \
	exit $$status

formal-proofs:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.result
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_TARGETS); \
	status=0; \
	for run in $(FORMAL_RUNS); do \
	  result=$(FORMAL_DIR)/$${run%%:*}-$${run##*:}.result; \
	  grep -q '^PASS' $$result 2>/dev/null || status=1; \
	done; \
	echo "formal proofs: $$(( $$(date +%s) - start )) s wall"; \
	exit $$status

# One run. The recipe always succeeds and leaves its verdict in a result file
$(FORMAL_TARGETS): formal-run-%:
	@name=$(firstword $(subst ., ,$*)); task=$(lastword $(subst ., ,$*)); \
	log=$(FORMAL_DIR)/$$name-$$task.log; \
	result=$(FORMAL_DIR)/$$name-$$task.result; \
	start=$$(date +%s); \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$name-$$task \
	  dv/formal/$$name.sby $$task > $$log 2>&1; \
	code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$code -eq 0 ] && grep -q 'DONE (PASS' $$log; then \
	  echo "PASS formal $$name $$task ($$seconds s)" | tee $$result; \
	else \
	  echo "FAIL formal $$name $$task ($$seconds s, see $$log)" | tee $$result; \
	  grep -E 'failed assertion|DONE|ERROR' $$log | tail -5; \
	fi

# ----------------------------------------------------------------------------
# Concurrent properties in the simulator
# ----------------------------------------------------------------------------

# The predictor unit test with the predictor properties bound in, the
# top-level tests with the FTQ and predictor properties bound in, and the
# uop-cache unit test and the FTQ unit test's restart cases built at the
# reduced sizes of the proofs. A run fails on any property or assumption
# report. A top-level test in the known
# failures may fail its own checks, but not a property. FORMAL_SIM_JOBS
# simulations run at once.
FORMAL_SIM_DIR  := $(BUILD)/formal-sim
FORMAL_SIM_JOBS ?= 4

FORMAL_SIM_BPU := $(addprefix formal-sim-bpu-,$(shell cat dv/unit/bpu/seeds 2>/dev/null))
FORMAL_SIM_TOP := $(addprefix formal-sim-top-,$(subst :,.,$(TOP_TESTS)))
FORMAL_SIM_UC  := $(addprefix formal-sim-uc-,$(shell cat dv/unit/uop_cache/seeds 2>/dev/null))
FORMAL_SIM_FTQ := formal-sim-ftq-restarts

.PHONY: formal-sim $(FORMAL_SIM_BPU) $(FORMAL_SIM_TOP) $(FORMAL_SIM_UC) $(FORMAL_SIM_FTQ)

formal-sim: programs check-tools
	@mkdir -p $(FORMAL_SIM_DIR)
	@rm -f $(FORMAL_SIM_DIR)/*.result
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_SIM_JOBS) $(FORMAL_SIM_BPU) $(FORMAL_SIM_TOP) $(FORMAL_SIM_UC) \
	  $(FORMAL_SIM_FTQ); \
	expected=$(words $(FORMAL_SIM_BPU) $(FORMAL_SIM_TOP) $(FORMAL_SIM_UC) $(FORMAL_SIM_FTQ)); \
	passed=$$(cat $(FORMAL_SIM_DIR)/*.result 2>/dev/null | grep -c '^PASS'); \
	echo "formal-sim: $$passed of $$expected runs passed, $$(( $$(date +%s) - start )) s wall"; \
	test "$$passed" -eq "$$expected"

$(FORMAL_SIM_BPU): formal-sim-bpu-%:
	@log=$(FORMAL_SIM_DIR)/bpu-seed$*.log; result=$(FORMAL_SIM_DIR)/bpu-seed$*.result; \
	if $(call sim_run,dv/formal/bpu_sim.f,tb_bpu,$*,$$log,-Idv/formal) \
	   && grep -q "TEST PASSED" $$log && ! grep -q "property .* failed" $$log; then \
	  echo "PASS formal-sim bpu seed $*" | tee $$result; \
	else \
	  echo "FAIL formal-sim bpu seed $* (see $$log)" | tee $$result; \
	fi

$(FORMAL_SIM_UC): formal-sim-uc-%:
	@log=$(FORMAL_SIM_DIR)/uop_cache-seed$*.log; result=$(FORMAL_SIM_DIR)/uop_cache-seed$*.result; \
	if $(call sim_run,dv/unit/uop_cache/files.f,tb_uop_cache,$*,$$log,$(call sim_define,FLU_FORMAL)) \
	   && grep -q "TEST PASSED" $$log; then \
	  echo "PASS formal-sim uop_cache reduced sizes seed $*" | tee $$result; \
	else \
	  echo "FAIL formal-sim uop_cache reduced sizes seed $* (see $$log)" | tee $$result; \
	fi

# The directed restart cases alone, because the random model of the FTQ
# unit test assumes the shipped sizes
$(FORMAL_SIM_FTQ):
	@log=$(FORMAL_SIM_DIR)/ftq-restarts.log; result=$(FORMAL_SIM_DIR)/ftq-restarts.result; \
	if $(call sim_run,dv/unit/ftq/files.f,tb_ftq,$(SEED),$$log,$(call sim_define,FLU_FORMAL) +restart_cases) \
	   && grep -q "TEST PASSED" $$log; then \
	  echo "PASS formal-sim ftq restart cases reduced sizes" | tee $$result; \
	else \
	  echo "FAIL formal-sim ftq restart cases reduced sizes (see $$log)" | tee $$result; \
	fi

$(FORMAL_SIM_TOP): formal-sim-top-%:
	@test=$(firstword $(subst ., ,$*)); program=$(lastword $(subst ., ,$*)); \
	log=$(FORMAL_SIM_DIR)/$$test.log; result=$(FORMAL_SIM_DIR)/top-$$test.result; \
	$(call sim_run,dv/formal/top_sim.f,tb_top,$(SEED),$$log,-Idv/formal +test=$$test \
	  +program=$(PROGRAM_DIR)/$$program +seed=$(SEED) $(call sim_random_init,$(SEED),flu_top)); \
	if grep -q -E "(property|assumption) .* failed" $$log; then \
	  echo "FAIL formal-sim top $$test (see $$log)" | tee $$result; \
	elif grep -q "^TEST PASSED" $$log; then \
	  echo "PASS formal-sim top $$test" | tee $$result; \
	elif echo " $(KNOWN_FAILURES) " | grep -q " $$test "; then \
	  echo "PASS formal-sim top $$test (known failure of the test, no property failed)" \
	    | tee $$result; \
	else \
	  echo "FAIL formal-sim top $$test (see $$log)" | tee $$result; \
	fi
