# ============================================================================
# pnr_config.mk : OpenROAD flow configuration of one unit layout
# ============================================================================

# The pnr target of the Makefile sets PNR_UNIT, PNR_LAYOUT and PNR_PARAMS
# (name=value pairs) for each layout, and every layout shares this file and
# syn/hic.sdc.
HIC_ROOT               := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME      = $(PNR_UNIT)
export DESIGN_NICKNAME  = hic
export FLOW_VARIANT     = $(PNR_LAYOUT)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

export VERILOG_FILES        = $(addprefix $(HIC_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' \
                                $(HIC_ROOT)/rtl/hic_f.f))
export VERILOG_INCLUDE_DIRS = $(HIC_ROOT)/rtl
export VERILOG_TOP_PARAMS   = $(subst =, ,$(PNR_PARAMS))
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       :=
export SDC_FILE             = $(HIC_ROOT)/syn/hic.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

HIC_MACROS              = $(basename $(notdir $(wildcard $(HIC_ROOT)/rtl/macro/*.v)))
export ADDITIONAL_LEFS  = $(foreach m,$(HIC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(HIC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and repair
# ----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 20
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.35

# Hold is repaired with a margin because the flow repairs no hold after
# detailed routing, where the routed clock tree differs from its estimate.
export HOLD_SLACK_MARGIN ?= 20

# Every input carries a 50 ps minimum delay from the ideal clock edge, so
# hold repair buffers thousands of input paths once the tree is built. The
# hook lifts the repair's buffer limit above the 20% of instances that the
# flow allows by default.
export PRE_CTS_TCL          = $(HIC_ROOT)/syn/pnr_hooks.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HIC_ROOT)/syn/pnr_hooks.tcl
