# ============================================================================
# model.mk
# Murphi protocol models, make model
# ============================================================================

MODEL_SOURCES := dv/murphi/icache_protocol.m dv/murphi/fetch_pipeline.m
MODEL_BUILD   := build/model
MODEL_THREADS ?= 2
RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_CFLAGS  := -O2 -mcx16

MODEL_NAMES   := $(basename $(notdir $(MODEL_SOURCES)))
MODEL_RUNS    := $(addprefix $(MODEL_BUILD)/,$(addsuffix .log,$(MODEL_NAMES)))

.PHONY: model model-force
model: $(MODEL_RUNS)
	@for log in $(MODEL_RUNS); do \
	  echo "$$log: $$(grep -E 'states, .* rules fired' $$log | tail -n 1 | sed 's/^[[:space:]]*//')"; \
	done

# ----------------------------------------------------------------------------
# Generate, compile and run one checker
# ----------------------------------------------------------------------------

# Every call reruns the checkers. A run passes only when the checker exits
# with zero and reports no error.
$(MODEL_BUILD)/%.log: dv/murphi/%.m dv/murphi/model.mk model-force
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --threads $(MODEL_THREADS) --colour off --output $(MODEL_BUILD)/$*.c $<
	$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@rm -f $@
	@start=$$(date +%s); \
	if ! $(MODEL_BUILD)/$* > $@.run 2>&1; then \
	  sed -n '/error trace/,$$p' $@.run | head -n 80; \
	  echo "model $*: checker reported an error (full output in $@.run)"; \
	  exit 1; \
	fi; \
	if ! grep -q 'No error found' $@.run; then \
	  echo "model $*: no result line in $@.run"; \
	  exit 1; \
	fi; \
	end=$$(date +%s); \
	cp $@.run $@; \
	echo "run time $$((end - start)) s" >> $@

model-force:
