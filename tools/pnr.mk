# ============================================================================
# tools/pnr.mk
# Layout with laypnr, equivalence and gate-level runs
# ============================================================================

# make pnr                        every unit of PNR_UNITS, one after another,
#                                 then pnr-gate-top
# make -j2 pnr PNR_CORES=1        two units at a time, one core each
# make pnr-unit UNIT=flu_csr      one unit: synthesis, layout, checks
# make pnr-gate-top               whole-block netlist in one top-level test
# Results go to $(BUILD)/pnr/<top>/: the flow's folders, flow.log,
# figures.txt, equiv/ and gate/.

PNR_EXE        ?= $(shell command -v laypnr)
EQUIV_CMD      ?= eqcheck
PNR_CORES      ?= 3

# The virtual clock of the ports follows the clock tree (syn/flu.sdc)
PNR_ALIGN_VIRTUAL_CLOCKS ?= 1
PNR_PORTS_HOOK           := $(abspath tools/pnr_ports.tcl)
PNR_CONFIG     := $(abspath syn/config.mk)
PNR_READER     := syn/layout_report.py
PNR_WATCH      := syn/gate_watch.py
PNR_SHIM       := syn/gate_shim.py
PNR_DIR        := $(abspath $(BUILD))/pnr
# Longest first, so that with -j2 the other units share the second slot
PNR_UNITS      ?= flu_ftq flu_csr flu_bpu flu_icache
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
EQUIV_WALL_S   ?= 3600
EQUIV_THREADS  ?= 2

# Random start values of the RTL runs
PNR_START_SEEDS ?= 11 12

# Top-level test of the whole block's synthesized netlist, and its program
PNR_GATE_TOP_TEST    ?= straight_ipc
PNR_GATE_TOP_PROGRAM ?= straight

# A control output is a valid, a ready or any one-bit output
PNR_CONTROL_UNKNOWN := ^GATE WATCH unknown ([a-z_0-9]*(valid|ready)[a-z_0-9]* |[a-z_0-9]+ width 1 )

# ----------------------------------------------------------------------------
# Flow
# ----------------------------------------------------------------------------

# The synthesized netlist and the constraints are placed where the flow's own
# synthesis would leave them, and -o keeps make from redoing that step. The
# flow runs its stages one at a time (-j1), since under make -j2 it asks for
# a stage's constraints before the stage has written them.
# $(call pnr_flow,TOP)
define pnr_flow
	@work=$(PNR_DIR)/$(1); results=$$work/results/asap7/$(1)/base; \
	netlist=$(abspath $(SYNTH_DIR))/$(1)/$(1).v; \
	[ -n "$(FLOW_HOME)" ] || { echo "FAIL pnr $(1): FLOW_HOME is not set"; exit 1; }; \
	[ -x "$(PNR_EXE)" ] || { echo "FAIL pnr $(1): missing tool laypnr"; exit 1; }; \
	[ -s $$netlist ] || { echo "FAIL pnr $(1): no netlist $$netlist"; exit 1; }; \
	rm -rf $$work/results $$work/logs $$work/reports $$work/objects $$work/figures.txt; \
	mkdir -p $$results; \
	cp -p $$netlist $$results/1_2_yosys.v; \
	cp -p syn/flu.sdc $$results/1_2_yosys.sdc; \
	echo "pnr $(1), log $$work/flow.log"; \
	start=$$(date +%s); \
	TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) FLU_NETLIST=$$netlist \
	  WORK_HOME=$$work OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  PNR_ALIGN_VIRTUAL_CLOCKS=$(PNR_ALIGN_VIRTUAL_CLOCKS) POST_SYNTH_TCL=$(PNR_PORTS_HOOK) \
	  -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc \
	  finish > $$work/flow.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$$status $$seconds" > $$work/flow_status.txt; \
	if [ $$status -ne 0 ]; then \
	  tail -30 $$work/flow.log; echo "FAIL pnr $(1): flow exit status $$status"; exit 1; \
	fi
endef

# Exit status 2 of the reader is a missed target, judged at the end of the run
# $(call pnr_figures,TOP)
define pnr_figures
	@work=$(PNR_DIR)/$(1); \
	python3 $(PNR_READER) $$work $(1) > $$work/figures.txt; status=$$?; \
	cat $$work/figures.txt; \
	[ $$status -eq 0 ] || [ $$status -eq 2 ] || { echo "FAIL pnr $(1): reports"; exit 1; }
endef

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------

# The reference is the RTL as one flat module with the macros as boxes.
# Where it holds unknown values (an x, an undriven net, a case without a
# default), these may take any value that serves in the netlist. The
# checker refuses inputs in its working folder and paths through links, so
# it runs in the real folder with its inputs in in/.
# $(call pnr_reference,TOP)
define pnr_reference
	@dir=$$(realpath -m $(PNR_DIR)/$(1)/equiv); rm -rf $$dir; mkdir -p $$dir/in; \
	gatesyn ref --top $(1) -I rtl $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) \
	  --findings $$dir/findings.txt -o $$dir/in/ref.v \
	  $$(grep -v '^\s*$$' $(SYNTH_DIR)/$(1)/files.f) > $$dir/ref.log 2>&1 \
	  || { tail -20 $$dir/ref.log; echo "FAIL equiv $(1): reference"; exit 1; }; \
	grep -q '^stop' $$dir/findings.txt && { grep '^stop' $$dir/findings.txt; echo "FAIL equiv $(1): no reference"; exit 1; }; \
	if grep -Eq '^(x|undriven|full_case|parallel_case) ' $$dir/findings.txt; then \
	  echo dont_care > $$dir/golden_x.txt; \
	  echo "equiv $(1): the reference holds unknown values, golden_x dont_care:"; \
	  grep -E '^(x|undriven|full_case|parallel_case) ' $$dir/findings.txt | head -5; \
	else \
	  echo free > $$dir/golden_x.txt; \
	fi
endef

# $(call pnr_equiv_job,TOP,GOLDEN,CANDIDATE)
pnr_equiv_job = \
	echo "input_paths:"; \
	echo "  - [$(2)]"; \
	echo "  - [$(3)]"; \
	echo "verilog_design1_top: '$(1)'"; \
	echo "verilog_design2_top: '$(1)'"; \
	echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma) ,$(strip $(foreach lib,$(SYNTH_LIBS),'$(lib)')))]"; \
	echo "clock: ['clk_i']"; \
	echo "budget_wall_s: $(EQUIV_WALL_S)"; \
	echo "threads: $(EQUIV_THREADS)"

# $(call pnr_equiv_run,TOP,NAME)
define pnr_equiv_run
	start=$$(date +%s); \
	( cd $$dir && $(EQUIV_CMD) --config job_$(2).yaml > $(2).log 2>&1 ); status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ]; then \
	  echo "PASS equiv $(1) $(2) ($$seconds s)"; \
	  grep -o "Verdict: .*" $$dir/$(2).log; \
	else \
	  grep -E "Verdict|diagnosis" $$dir/$(2).log | tail -3; \
	  echo "FAIL equiv $(1) $(2): exit status $$status ($$seconds s)"; exit 1; \
	fi
endef

# The synthesized netlist against the RTL, from reset, registers free. The
# stages of synthesis, where it wrote them, guide the search; without them a
# unit of some 60,000 cells and more may not finish in the budget.
# $(call pnr_equiv_synth,TOP)
define pnr_equiv_synth
	@dir=$$(realpath -m $(PNR_DIR)/$(1)/equiv); \
	cp $(SYNTH_DIR)/$(1)/$(1).v $$dir/in/synth.v; \
	{ $(call pnr_equiv_job,$(1),'in/ref.v'$(pnr_comma) 'in/ref.v.boxes','in/synth.v'$(pnr_comma) 'in/ref.v.boxes'); \
	  echo "mode: replace"; \
	  echo "reset: {rst_ni: 0}"; \
	  echo "reset_cycles: 2"; \
	  echo "golden_x: $$(cat $$dir/golden_x.txt)"; \
	  echo "coarse_cells: true"; \
	  echo "report_json: 'report_synth.json'"; \
	  if [ -d $(SYNTH_DIR)/$(1)/stages ]; then echo "hints: ['in/st']"; fi; \
	} > $$dir/job_synth.yaml; \
	rm -rf $$dir/in/st; \
	if [ -d $(SYNTH_DIR)/$(1)/stages ]; then cp -r $(SYNTH_DIR)/$(1)/stages $$dir/in/st; fi; \
	$(call pnr_equiv_run,$(1),synth)
endef

# The routed netlist against the synthesized one, register by register.
# Layout keeps every register, so the strict check holds and is quick, and
# with the check above it proves the routed netlist equal to the RTL.
# $(call pnr_equiv_route,TOP)
define pnr_equiv_route
	@dir=$$(realpath -m $(PNR_DIR)/$(1)/equiv); \
	cp $(SYNTH_DIR)/$(1)/$(1).v $$dir/in/synth.v; \
	cp $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v $$dir/in/route.v; \
	{ $(call pnr_equiv_job,$(1),'in/synth.v','in/route.v'); \
	  echo "mode: strict"; \
	  echo "registers: paired"; \
	  echo "report_json: 'report_route.json'"; \
	} > $$dir/job_route.yaml; \
	$(call pnr_equiv_run,$(1),route)
endef

pnr_comma := ,
pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)

# ----------------------------------------------------------------------------
# Gate level
# ----------------------------------------------------------------------------

# The routed netlist replaces the unit's RTL in its testbench file list,
# inside a shim with the RTL's ports, and the packages stay for the
# testbench, which is compiled with FLU_GATE_LEVEL defined so that it leaves
# out its reads of the RTL hierarchy. Every register starts unknown, and a
# watch bound to the netlist counts the cycles after reset in which an
# output is unknown. A payload may be unknown while its valid is low, but a
# control output (a valid, a ready or any one-bit output) may not.
# $(call pnr_gate,TOP)
define pnr_gate
	@unit=$(patsubst flu_%,%,$(1)); dir=$(PNR_DIR)/$(1)/gate; rm -rf $$dir; mkdir -p $$dir; \
	netlist=$(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.v; \
	python3 $(PNR_SHIM) rtl/$(1).sv $$netlist $(1) $$dir || { echo "FAIL gate $(1): shim"; exit 1; }; \
	python3 $(PNR_WATCH) $$dir/netlist.v $(1)_gates $$dir/watch.sv || { echo "FAIL gate $(1): watch"; exit 1; }; \
	{ printf '%s\n' $(PNR_CELL_MODELS); \
	  grep '^rtl/.*_pkg\.sv$$' dv/unit/$$unit/files.f; \
	  echo $$dir/netlist.v; \
	  echo $$dir/shim.sv; \
	  grep -v '^rtl/' dv/unit/$$unit/files.f; \
	  echo $$dir/watch.sv; } > $$dir/files.f; \
	seed=$$(cat dv/unit/$$unit/seeds 2>/dev/null | awk '{ print $$1; exit }'); seed=$${seed:-$(SEED)}; \
	log=$$dir/seed$$seed.log; \
	start=$$(date +%s); \
	if $(call sim_run,$$dir/files.f,tb_$$unit,$$seed,$$log,-nospecify $(call sim_define,FLU_GATE_LEVEL)) \
	   && grep -q "TEST PASSED" $$log; then \
	  echo "PASS gate $(1) seed $$seed ($$(( $$(date +%s) - start )) s)"; \
	  grep "^GATE WATCH" $$log || { echo "FAIL gate $(1): no watch report"; exit 1; }; \
	  if grep -E "$(PNR_CONTROL_UNKNOWN)" $$log; then \
	    echo "FAIL gate $(1): a control output is unknown after reset"; exit 1; \
	  fi; \
	else \
	  tail -20 $$log; echo "FAIL gate $(1) seed $$seed (see $$log)"; exit 1; \
	fi
endef

# The synthesized netlist of flu_top in the top-level testbench, in the same
# shim and watch. The test is judged after the watch, so that a failed test
# still reports the outputs that were unknown.
define pnr_gate_top
	@dir=$(PNR_DIR)/flu_top/gate; rm -rf $$dir; mkdir -p $$dir; \
	netlist=$(abspath $(SYNTH_DIR))/flu_top/flu_top.v; \
	[ -s $$netlist ] || { echo "FAIL gate flu_top: no netlist $$netlist"; exit 1; }; \
	program=$(PROGRAM_DIR)/$(PNR_GATE_TOP_PROGRAM); \
	[ -s $$program.img ] || { echo "FAIL gate flu_top: no program $$program.img"; exit 1; }; \
	python3 $(PNR_SHIM) rtl/flu_top.sv $$netlist flu_top $$dir || { echo "FAIL gate flu_top: shim"; exit 1; }; \
	python3 $(PNR_WATCH) $$dir/netlist.v flu_top_gates $$dir/watch.sv || { echo "FAIL gate flu_top: watch"; exit 1; }; \
	{ printf '%s\n' $(PNR_CELL_MODELS); \
	  grep '^rtl/.*_pkg\.sv$$' rtl/flu.f; \
	  echo $$dir/netlist.v; \
	  echo $$dir/shim.sv; \
	  grep -v '^-f ' $(TOP_FILES); \
	  echo $$dir/watch.sv; } > $$dir/files.f; \
	log=$$dir/$(PNR_GATE_TOP_TEST).log; \
	start=$$(date +%s); \
	$(call sim_run,$$dir/files.f,tb_top,$(SEED),$$log,+test=$(PNR_GATE_TOP_TEST) +program=$$program \
	  +seed=$(SEED) -nospecify $(call sim_define,FLU_GATE_LEVEL)); status=$$?; \
	echo "gate flu_top $(PNR_GATE_TOP_TEST) seed $(SEED): exit status $$status ($$(( $$(date +%s) - start )) s)"; \
	grep -E "^result:" $$log; \
	grep "^GATE WATCH" $$log || { tail -20 $$log; echo "FAIL gate flu_top: no watch report (see $$log)"; exit 1; }; \
	if grep -E "$(PNR_CONTROL_UNKNOWN)" $$log; then \
	  echo "FAIL gate flu_top: a control output is unknown after reset"; exit 1; \
	fi; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED" $$log; then \
	  echo "PASS gate flu_top $(PNR_GATE_TOP_TEST) seed $(SEED)"; \
	else \
	  grep -E "ERROR|FATAL|Error" $$log | head -5; echo "FAIL gate flu_top $(PNR_GATE_TOP_TEST) (see $$log)"; exit 1; \
	fi
endef

# The unit's RTL from random two-state start values, with its testbench
# $(call pnr_start,TOP)
define pnr_start
	@unit=$(patsubst flu_%,%,$(1)); dir=$(PNR_DIR)/$(1)/start; rm -rf $$dir; mkdir -p $$dir; \
	seed=$$(cat dv/unit/$$unit/seeds 2>/dev/null | awk '{ print $$1; exit }'); seed=$${seed:-$(SEED)}; \
	for start in $(PNR_START_SEEDS); do \
	  log=$$dir/start$$start.log; \
	  if $(call sim_run,dv/unit/$$unit/files.f,tb_$$unit,$$seed,$$log,$(call sim_random_init,$$start,$(1))) \
	     && grep -q "TEST PASSED" $$log; then \
	    echo "PASS random start $(1) start $$start seed $$seed"; \
	  else \
	    tail -20 $$log; echo "FAIL random start $(1) start $$start (see $$log)"; exit 1; \
	  fi; \
	done
endef

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: pnr pnr-unit pnr-check-tools

pnr-check-tools:
	@for command in gatesyn laypnr eqcheck poppy; do \
	  command -v $$command > /dev/null || { echo "FAIL pnr: missing tool $$command"; exit 1; }; \
	done

# Each step runs even when an earlier check failed, and the unit fails at
# the end on any failed step or missed target.
pnr-unit: pnr-check-tools
	@[ -n "$(UNIT)" ] || { echo "FAIL pnr-unit: give UNIT=flu_<unit>"; exit 1; }
	@mkdir -p $(PNR_DIR)/$(UNIT)
	@start=$$(date +%s); failed=0; \
	$(MAKE) --no-print-directory synth-unit UNIT=$(UNIT) > $(PNR_DIR)/$(UNIT)/synth.out 2>&1 \
	  || { tail -5 $(PNR_DIR)/$(UNIT)/synth.out; echo "FAIL pnr-unit $(UNIT): synthesis"; exit 1; }; \
	$(MAKE) --no-print-directory pnr-step-flow UNIT=$(UNIT) || exit 1; \
	$(MAKE) --no-print-directory pnr-step-figures UNIT=$(UNIT) || failed=1; \
	$(MAKE) --no-print-directory pnr-step-equiv UNIT=$(UNIT) || failed=1; \
	$(MAKE) --no-print-directory pnr-step-equiv-route UNIT=$(UNIT) || failed=1; \
	$(MAKE) --no-print-directory pnr-step-gate UNIT=$(UNIT) || failed=1; \
	$(MAKE) --no-print-directory pnr-step-start UNIT=$(UNIT) || failed=1; \
	grep -q MISSED $(PNR_DIR)/$(UNIT)/figures.txt && failed=1; \
	echo "pnr-unit $(UNIT) wall time (s)  $$(( $$(date +%s) - start ))"; \
	[ $$failed -eq 0 ] && echo "PASS pnr-unit $(UNIT)" || { echo "FAIL pnr-unit $(UNIT)"; exit 1; }

# Every unit runs to its end whatever the others give. Its output goes to
# <unit>.out and its verdict with its wall time to <unit>.status.
PNR_UNIT_TARGETS := $(addprefix pnr-all-,$(PNR_UNITS))
.PHONY: $(PNR_UNIT_TARGETS)

$(PNR_UNIT_TARGETS): pnr-all-%:
	@mkdir -p $(PNR_DIR); rm -f $(PNR_DIR)/$*.status; \
	echo "pnr-unit $* started $$(date -u +%H:%M:%S), output $(PNR_DIR)/$*.out"; \
	start=$$(date +%s); \
	$(MAKE) --no-print-directory pnr-unit UNIT=$* > $(PNR_DIR)/$*.out 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	echo "$$verdict pnr-unit $* ($$seconds s)" | tee $(PNR_DIR)/$*.status

# The whole block's netlist runs its top-level test after the units
pnr: $(PNR_UNIT_TARGETS)
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  grep -E '^(PASS|FAIL) ' $(PNR_DIR)/$$unit.out; \
	  grep -q '^PASS' $(PNR_DIR)/$$unit.status 2>/dev/null || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr-gate-top || failed="$$failed flu_top"; \
	[ -z "$$failed" ] && echo "PASS pnr" || { echo "FAIL pnr:$$failed"; exit 1; }

# Synthesis of the whole block, the programs and the gate-level test
.PHONY: pnr-gate-top pnr-step-gate-top
pnr-gate-top: pnr-check-tools
	@mkdir -p $(BUILD)
	@$(MAKE) --no-print-directory synth > $(BUILD)/synth_flu_top.out 2>&1 \
	  || { tail -5 $(BUILD)/synth_flu_top.out; echo "FAIL pnr-gate-top: synthesis"; exit 1; }
	@$(MAKE) --no-print-directory programs > $(BUILD)/programs.out 2>&1 \
	  || { tail -5 $(BUILD)/programs.out; echo "FAIL pnr-gate-top: programs"; exit 1; }
	@$(MAKE) --no-print-directory pnr-step-gate-top

pnr-step-gate-top:
	$(call pnr_gate_top)

.PHONY: pnr-step-flow pnr-step-figures pnr-step-equiv pnr-step-equiv-route pnr-step-gate pnr-step-start
pnr-step-flow:
	$(call pnr_flow,$(UNIT))
pnr-step-figures:
	$(call pnr_figures,$(UNIT))
pnr-step-equiv:
	$(call pnr_reference,$(UNIT))
	$(call pnr_equiv_synth,$(UNIT))
pnr-step-equiv-route:
	@mkdir -p $(PNR_DIR)/$(UNIT)/equiv/in
	$(call pnr_equiv_route,$(UNIT))
pnr-step-gate:
	$(call pnr_gate,$(UNIT))
pnr-step-start:
	$(call pnr_start,$(UNIT))
