# =============================================================================
# config.mk : OpenROAD flow settings for lx_dmc and its units
# =============================================================================
# LX_UNIT selects the top: lx_dmc for synthesis of the whole block, or one of
# the flat-port unit wrappers in syn/ for layout.
export LX_UNIT            ?= lx_dmc
export PLATFORM            = asap7
export DESIGN_NAME         = $(LX_UNIT)
export DESIGN_NICKNAME     = $(LX_UNIT)

export LX_ROOT            ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
# A unit reads every wrapper, because the half-depth scheduler wrapper
# instantiates the full-depth one.
export VERILOG_FILES       = $(addprefix $(LX_ROOT)/,$(shell cat $(LX_ROOT)/rtl/lx_dmc.f)) \
                             $(if $(filter-out lx_dmc,$(LX_UNIT)),$(wildcard $(LX_ROOT)/syn/lx_*_flat.sv))
export SDC_FILE            = $(LX_ROOT)/syn/lx_dmc.sdc

# Synthesis
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =
export SYNTH_HIERARCHICAL ?= 0

# Register file macros
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# Corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION   ?= 45
export PLACE_DENSITY      ?= 0.55

# The sequencer has more pins than the perimeter of a 45 % core holds
ifeq ($(LX_UNIT),lx_fsc_flat)
  export CORE_UTILIZATION  = 20
endif

# Detailed routing of these two did not finish at 45 %
ifneq ($(filter lx_bank_flat lx_sched_reduced_flat,$(LX_UNIT)),)
  export CORE_UTILIZATION  = 30
  export PLACE_DENSITY     = 0.40
endif

# Hold margin
# Detailed routing cost the AXI port 18.3 ps of hold at its macro inputs, and
# the flow repairs hold only before it, so repair aims 20 ps above zero. A
# 30 ps margin stopped clock tree synthesis at the flow's hold buffer limit.
ifeq ($(LX_UNIT),lx_axi_port_flat)
  export HOLD_SLACK_MARGIN = 20
endif

# The bank machines missed hold by 0.6 ps after detailed routing without one
ifeq ($(LX_UNIT),lx_bank_flat)
  export HOLD_SLACK_MARGIN = 10
endif

# Final report of the DVFS input bound, read by the layout check
export POST_FINAL_REPORT_TCL = $(LX_ROOT)/syn/async_report.tcl
