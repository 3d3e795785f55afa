# ============================================================================
# tools/synth.mk
# Synthesis and timing reports with gatesyn
# ============================================================================

# make synth                      whole design, top flu_top, from rtl/flu.f
# make synth-unit UNIT=flu_ftq    one unit, files from dv/unit/ftq/files.f
# Results go to $(BUILD)/synth/<top>/: netlist, summary and reports.

SYNTH_CMD      ?= gatesyn
SYNTH_SCRIPT   := tools/synth.tcl
SYNTH_SDC      ?= syn/flu.sdc
SYNTH_THREADS  ?= 2
SYNTH_TOP      ?= flu_top
SYNTH_FILES    ?= rtl/flu.f
SYNTH_DIR      := $(BUILD)/synth

# Largest register array built from flops, the uop cache's tag array. The
# value and its reason are given in syn/README.rst, and every array over
# 4,096 bits is listed after the run.
SYNTH_MEMORY_MAX_BITS ?= 20480

# ----------------------------------------------------------------------------
# ASAP7 libraries, slow corner
# ----------------------------------------------------------------------------

# Cells are timed in ps and the macros in ns, so the macros come last and
# the first cell library sets the units.
ASAP7_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib))
SYNTH_LIBS       = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# Messages that mean a constraint was not applied: a command that failed
# (SDC-002), registers without a clock (SDC-003) or a port without one
# (SDC-006).
SYNTH_BAD_NOTES := SDC-002|SDC-003|SDC-006

# $(call synth_run,TOP,FILELIST)
define synth_run
	@out=$(SYNTH_DIR)/$(1); mkdir -p $$out; \
	[ -n "$(FLOW_HOME)" ] || { echo "FAIL synth $(1): FLOW_HOME is not set"; exit 1; }; \
	command -v $(SYNTH_CMD) > /dev/null || { echo "FAIL synth $(1): missing tool $(SYNTH_CMD)"; exit 1; }; \
	for lib in $(SYNTH_LIBS); do \
	  [ -f $$lib ] || { echo "FAIL synth $(1): missing library $$lib"; exit 1; }; \
	done; \
	[ -n "$(SYNTH_MACRO_LIBS)" ] || { echo "FAIL synth $(1): no fakeram libraries"; exit 1; }; \
	rm -f $$out/*.txt $$out/*.v $$out/synth.log; \
	echo "synth $(1) from $(2), log $$out/synth.log"; \
	start=$$(date +%s); \
	TMPDIR=/tmp $(SYNTH_CMD) $(SYNTH_SCRIPT) $(1) $(2) $(SYNTH_SDC) $$out $(SYNTH_THREADS) \
	  $(SYNTH_MEMORY_MAX_BITS) \
	  $(SYNTH_LIBS) > $$out/synth.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ]; then \
	  tail -20 $$out/synth.log; echo "FAIL synth $(1): exit status $$status"; exit 1; \
	fi; \
	if grep -E "$(SYNTH_BAD_NOTES)" $$out/synth.log; then \
	  echo "FAIL synth $(1): constraints not applied"; exit 1; \
	fi; \
	[ -s $$out/summary.txt ] || { echo "FAIL synth $(1): no summary"; exit 1; }; \
	cat $$out/summary.txt; \
	awk '$$0 ~ /bits/ { for (i = 1; i < NF; i++) if ($$(i+1) ~ /^bits/ && $$i + 0 > 4096) print "flop array over 4096 bits: " $$0 }' \
	  $$out/memories.txt; \
	sed -n "s/.*FLOW-040\] /layout estimate: /p" $$out/synth.log; \
	echo "run time (s)                 $$seconds"; \
	echo "worst paths by register, all starts:"; head -5 $$out/worst_groups_all.txt; \
	echo "worst paths by register, from registers:"; head -5 $$out/worst_groups_from_reg.txt; \
	awk '/worst setup slack/ { exit !($$NF >= 0) }' $$out/summary.txt \
	  && echo "setup met at the given clock" \
	  || echo "setup VIOLATED at the given clock (see $$out/timing.txt)"; \
	$(call gatesyn_warning_check,$$out/synth.log,synth $(1))
endef

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: synth synth-unit

synth:
	$(call synth_run,$(SYNTH_TOP),$(SYNTH_FILES))

# A unit's RTL files are the rtl/ lines of its testbench file list, unless
# UNIT_FILES names a list.
UNIT_FILES ?= $(SYNTH_DIR)/$(UNIT)/files.f

synth-unit:
	@[ -n "$(UNIT)" ] || { echo "FAIL synth-unit: give UNIT=flu_<unit>"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$(UNIT)
	@if [ "$(UNIT_FILES)" = "$(SYNTH_DIR)/$(UNIT)/files.f" ]; then \
	  list=dv/unit/$(patsubst flu_%,%,$(UNIT))/files.f; \
	  [ -f $$list ] || { echo "FAIL synth-unit: no $$list, give UNIT_FILES"; exit 1; }; \
	  grep '^rtl/' $$list > $(UNIT_FILES) || { echo "FAIL synth-unit: no RTL in $$list"; exit 1; }; \
	fi
	$(call synth_run,$(UNIT),$(UNIT_FILES))
