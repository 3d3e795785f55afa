# ============================================================================
# config.mk
# Layout settings of Fluela-IFU in ASAP7
# ============================================================================

# One configuration serves the whole block and every unit laid out alone.
# The caller gives DESIGN_NAME, FLU_NETLIST (the synthesized netlist of that
# top) and WORK_HOME.

FLU_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM            = asap7
export DESIGN_NAME        ?= flu_top
export DESIGN_NICKNAME     = $(DESIGN_NAME)

export SYNTH_NETLIST_FILES = $(FLU_NETLIST)
export SDC_FILE            = $(FLU_SYN_DIR)/flu.sdc

# Ports on a virtual clock aligned with the tree (flu.sdc)
export FLU_VIRTUAL_PORTS  ?= 1

# Same memory limit as synthesis (syn/README.rst, section 3)
export SYNTH_MEMORY_MAX_BITS = 20480

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

# Every fakeram view is listed, so that any unit links. The macros have no
# layout of their own, so the merged GDS leaves them empty.
FLU_MACRO_NAMES = $(sort $(basename $(notdir \
                    $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef) \
                    $(wildcard $(PLATFORM_DIR)/lef/fakeregfile*.lef))))

export ADDITIONAL_LEFS = $(foreach macro,$(FLU_MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FLU_MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

# Setup and hold are signed off at both corners. The macros have one Liberty
# view, which serves both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN      ?= 2
export PLACE_DENSITY    ?= 0.60

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------

export PRE_CTS_TCL          = $(FLU_SYN_DIR)/layout_reset.tcl
export POST_FINAL_REPORT_TCL = $(FLU_SYN_DIR)/layout_report.tcl
