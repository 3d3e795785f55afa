# ============================================================================
# formal.mk
# Proof runs at the reduced sizes
# ============================================================================

# Each entry is <sby file>:<task>. Every run is kept, failing or not, and the
# target fails unless all of them pass.
FORMAL_RUNS    ?= ftq:prove bpu:prove align:kept_bmc
FORMAL_TIMEOUT ?= 1800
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
