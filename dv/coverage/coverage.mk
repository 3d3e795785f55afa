# ============================================================================
# coverage.mk
# Line and branch coverage of the RTL under Verilator
# ============================================================================

ifndef COVERAGE_MK
COVERAGE_MK := $(lastword $(MAKEFILE_LIST))

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

COV_DIR         := $(BUILD)/coverage
COV_TARGET      := 90
COV_EXCLUSIONS  := dv/coverage/exclusions
# Units in order of the size of their testbench, largest first, so that the
# longest builds start early and do not end the run alone
COV_TB_FILES    := $(wildcard dv/unit/*/tb_*.sv)
COV_BY_SIZE     := $(if $(COV_TB_FILES),$(shell ls -S $(COV_TB_FILES) | xargs -n 1 dirname | \
                     xargs -n 1 basename | awk '!seen[$$0]++'))
COV_UNITS       := $(COV_BY_SIZE) $(filter-out $(COV_BY_SIZE),$(sort $(notdir $(wildcard dv/unit/*))))
COV_JOBS        ?= 3
COV_BUILD_JOBS  ?= 1
# The uop-cache testbench compiles to the largest C++ of the units and ended
# the run alone, after 36 minutes at -O1 with two jobs; at -O0 with six it
# builds in about 8 minutes and its three seeds run in under a minute
COV_BUILD_JOBS_uop_cache ?= 6
COV_CXX_OPT_uop_cache    ?= -O0
COV_TOP_JOBS    ?= 2
# dv/coverage/top_opt.mk compiles the testbench's largest file at -O0
COV_CXX_OPT_top ?= -O1
COV_CXX_OPT     ?= -O1
COV_COVER_FILES := $(wildcard dv/cover/*.sv)
VERILATOR       ?= verilator
VERILATOR_COV   ?= verilator_coverage

# Line points in Verilator 5 come with branch points; user points are the
# cover properties of the RTL and of dv/cover/. The C++ of the models is
# compiled at -O1, which builds in about half the time of the default -Os
# and runs the tests nearly as fast.
COV_FLAGS := --binary --timing --assert --coverage-line --coverage-user -O2 \
             -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
             -Irtl -Idv dv/coverage/coverage.vlt

# $(call cov_opt,OPT) compiles the generated C++ at OPT
cov_opt = -MAKEFLAGS OPT_FAST=$(1) -MAKEFLAGS OPT_GLOBAL=$(1)

# The first error does not end a run, so that the log shows the whole run.
# Any error still fails it.
COV_RUN_ARGS := +verilator+error+limit+1000

# Top-level tests that fail under Verilator alone, each with its reason in
# dv/coverage/known_failures, count as known failures here too
COV_KNOWN_FAILURES := $(KNOWN_FAILURES) \
                      $(shell grep -v '^\#' dv/coverage/known_failures 2>/dev/null | cut -d' ' -f1)

COV_SOURCES := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/macros/*.sv dv/model/*.sv) dv/coverage/coverage.vlt

# $(call cov_check,LOG,STATUS) passes on exit status 0, the pass line and
# no error in the log
cov_check = test $(2) -eq 0 && grep -q "TEST PASSED" $(1) && ! grep -q -E "%Error|%Fatal" $(1)

.PHONY: coverage coverage-runs coverage-report

# Runs in parallel whatever -j the caller gave. A failed run does not stop
# the others, and the report still merges what passed, but it fails.
coverage: $(COV_EXCLUSIONS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -f $(COVERAGE_MK) \
	  -k -j $(COV_JOBS) coverage-runs; runs=$$?; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -f $(COVERAGE_MK) \
	  coverage-report; report=$$?; \
	echo "coverage took $$(( $$(date +%s) - start )) s"; \
	test $$runs -eq 0 && test $$report -eq 0

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------

# $(call cov_unit,UNIT) builds tb_UNIT once and runs it on each of its seeds
define cov_unit
$(COV_DIR)/unit/$(1)/Vtb: $(COV_SOURCES) $(wildcard dv/unit/$(1)/*.sv) dv/unit/$(1)/files.f
	@mkdir -p $$(@D)
	@echo "BUILD unit $(1)"
	@start=$$$$(date +%s); \
	$(VERILATOR) $(COV_FLAGS) $(call cov_opt,$(or $(COV_CXX_OPT_$(1)),$(COV_CXX_OPT))) \
	  --build-jobs $(or $(COV_BUILD_JOBS_$(1)),$(COV_BUILD_JOBS)) -f dv/unit/$(1)/files.f --top-module tb_$(1) \
	  -Mdir $$(@D)/obj -o ../Vtb > $$(@D)/build.log 2>&1 || \
	  { echo "BUILD ERROR unit $(1) (see $$(@D)/build.log)"; grep -m 5 "%Error" $$(@D)/build.log; exit 1; }; \
	echo "BUILT unit $(1) in $$$$(( $$$$(date +%s) - start )) s"

$(COV_DIR)/unit/$(1)/seed%.dat: $(COV_DIR)/unit/$(1)/Vtb
	@rm -f $$@
	@log=$$(@D)/seed$$*.log; \
	$$< +seed=$$* +verilator+seed+$$* $(COV_RUN_ARGS) +verilator+coverage+file+$$@.part > $$$$log 2>&1; \
	status=$$$$?; \
	if $$(call cov_check,$$$$log,$$$$status) && test -s $$@.part; then \
	  mv $$@.part $$@; echo "PASS unit $(1) seed $$*"; \
	else \
	  echo "FAIL unit $(1) seed $$* (see $$$$log)"; tail -5 $$$$log; exit 1; \
	fi

COV_DATS += $(foreach seed,$(shell cat dv/unit/$(1)/seeds 2>/dev/null || echo $(SEED)),$(COV_DIR)/unit/$(1)/seed$(seed).dat)
endef

$(foreach unit,$(COV_UNITS),$(eval $(call cov_unit,$(unit))))

# ----------------------------------------------------------------------------
# Top-level tests
# ----------------------------------------------------------------------------

# One build serves every top-level test. The cover points of the test plan
# are bound into it from dv/cover/.
$(COV_DIR)/top/Vtb: $(COV_SOURCES) $(wildcard dv/top/*.sv) $(TOP_FILES) $(COV_COVER_FILES)
	@mkdir -p $(@D)
	@echo "BUILD top"
	@start=$$(date +%s); \
	$(VERILATOR) $(COV_FLAGS) $(call cov_opt,$(COV_CXX_OPT_top)) -MAKEFLAGS -f -MAKEFLAGS $(abspath dv/coverage/top_opt.mk) \
	  --build-jobs $(COV_TOP_JOBS) -f $(TOP_FILES) $(COV_COVER_FILES) --top-module tb_top \
	  -Mdir $(@D)/obj -o ../Vtb > $(@D)/build.log 2>&1 || \
	  { echo "BUILD ERROR top (see $(@D)/build.log)"; grep -m 5 "%Error" $(@D)/build.log; exit 1; }; \
	echo "BUILT top in $$(( $$(date +%s) - start )) s"

# $(call cov_top,TEST,PROGRAM) runs one top-level test. A test listed in
# dv/top/known_failures or dv/coverage/known_failures that fails is
# reported, and its data is left out of the merge because its run was not
# checked to the end.
define cov_top
$(COV_DIR)/top/$(1).done: $(COV_DIR)/top/Vtb $(PROGRAM_DIR)/$(2).trace $(PROGRAM_DIR)/$(2).img
	@rm -f $$@ $(COV_DIR)/top/$(1).dat
	@log=$(COV_DIR)/top/$(1).log; \
	$(COV_DIR)/top/Vtb +test=$(1) +program=$(PROGRAM_DIR)/$(2) +seed=$(SEED) +verilator+seed+$(SEED) \
	  $(COV_RUN_ARGS) +verilator+coverage+file+$(COV_DIR)/top/$(1).part > $$$$log 2>&1; \
	status=$$$$?; \
	if $$(call cov_check,$$$$log,$$$$status) && test -s $(COV_DIR)/top/$(1).part; then \
	  mv $(COV_DIR)/top/$(1).part $(COV_DIR)/top/$(1).dat; echo pass > $$@; echo "PASS top $(1)"; \
	elif echo " $(COV_KNOWN_FAILURES) " | grep -q " $(1) "; then \
	  rm -f $(COV_DIR)/top/$(1).part; echo known > $$@; echo "KNOWN FAIL top $(1) (see $$$$log)"; \
	else \
	  echo "FAIL top $(1) (see $$$$log)"; grep -m 5 -E "%Error|%Fatal|ERROR|FATAL" $$$$log; exit 1; \
	fi

COV_TOP_DONE += $(COV_DIR)/top/$(1).done
endef

$(foreach entry,$(TOP_TESTS),$(eval $(call cov_top,$(firstword $(subst :, ,$(entry))),$(lastword $(subst :, ,$(entry))))))

# ----------------------------------------------------------------------------
# Merge and summary
# ----------------------------------------------------------------------------

# Every expected data file must be present; only a known failure of a top
# test stands in for its own. Missing data is listed in the summary, which
# then fails.
coverage-runs: $(COV_TOP_DONE) $(COV_DATS)

coverage-report:
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/missing.txt $(COV_DIR)/dats.txt $(COV_DIR)/known.txt
	@touch $(COV_DIR)/missing.txt $(COV_DIR)/dats.txt $(COV_DIR)/known.txt
	@for data in $(COV_DATS); do \
	  if test -s $$data; then echo $$data >> $(COV_DIR)/dats.txt; \
	  else echo $$data >> $(COV_DIR)/missing.txt; fi; \
	done; \
	for done in $(COV_TOP_DONE); do \
	  data=$${done%.done}.dat; \
	  if test -f $$done && grep -q pass $$done && test -s $$data; then echo $$data >> $(COV_DIR)/dats.txt; \
	  elif test -f $$done && grep -q known $$done; then echo $$data >> $(COV_DIR)/known.txt; \
	  else echo $$data >> $(COV_DIR)/missing.txt; fi; \
	done
	@test -s $(COV_DIR)/dats.txt || { echo "no coverage data"; exit 1; }
	@$(VERILATOR_COV) -write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/dats.txt) > $(COV_DIR)/merge.log 2>&1 || \
	  { echo "coverage merge failed (see $(COV_DIR)/merge.log)"; exit 1; }
	@rm -rf $(COV_DIR)/annotate
	@$(VERILATOR_COV) --annotate $(COV_DIR)/annotate --annotate-all $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log 2>&1 || { echo "coverage annotation failed"; exit 1; }
	@python3 dv/coverage/summary.py $(COV_DIR)/merged.dat $(COV_EXCLUSIONS) $(COV_TARGET) \
	  $(COV_DIR)/missing.txt $(COV_DIR)/known.txt $(COV_DIR)/summary.txt

endif
