# Idaho-SCP design configuration for OpenROAD-flow-scripts (DESIGN_CONFIG), platform asap7.
#
# syn/synth.mk passes three variables:
#   IDSCP_ROOT  repository root (absolute path)
#   IDSCP_CFG   server-main or bringup-min (the top's Config parameter 0 or 1)
#   IDSCP_UNIT  a module to build alone with syn/unit.sdc; empty builds idscp_top with
#               syn/idscp.sdc
# A unit that needs settings of its own (other than its name, configuration and SDC) puts them
# in syn/units/<unit>.mk, which is included after the settings below.

IDSCP_CFG  ?= server-main
IDSCP_UNIT ?=

IDSCP_CFG_ID_server-main   := 0
IDSCP_CFG_ID_bringup-min   := 1
IDSCP_CFG_NAME_server-main := ServerMain
IDSCP_CFG_NAME_bringup-min := BringupMin

ifeq ($(IDSCP_CFG_ID_$(IDSCP_CFG)),)
  $(error IDSCP_CFG must be server-main or bringup-min, not '$(IDSCP_CFG)')
endif

export PLATFORM = asap7

# Design, parameters and constraints. The top takes Config; a unit takes the configuration
# structure Cfg, set by name from idscp_cfg_pkg.
ifeq ($(strip $(IDSCP_UNIT)),)
  export DESIGN_NAME        = idscp_top
  export SDC_FILE           = $(IDSCP_ROOT)/syn/idscp.sdc
  export VERILOG_TOP_PARAMS = Config $(IDSCP_CFG_ID_$(IDSCP_CFG))
else
  export DESIGN_NAME        = $(IDSCP_UNIT)
  export SDC_FILE           = $(IDSCP_ROOT)/syn/unit.sdc
  export VERILOG_TOP_PARAMS = Cfg idscp_cfg_pkg::$(IDSCP_CFG_NAME_$(IDSCP_CFG))
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)
export FLOW_VARIANT    = $(IDSCP_CFG)

# Sources: the whole design's file list, with the asap7 RAM wrappers in place of the
# simulation models of idscp_ram_1p and idscp_ram_2p_mask, and the asap7 voter wrapper (one
# MAJx2 cell per bit) in place of the behavioural idscp_tmr_vote.
IDSCP_FLIST = python3 $(IDSCP_ROOT)/syn/flist.py \
  --swap $(IDSCP_ROOT)/rtl/common/ram.f=$(IDSCP_ROOT)/syn/ram/ram.f \
  --swap $(IDSCP_ROOT)/rtl/common/vote.f=$(IDSCP_ROOT)/syn/cells/vote.f $(IDSCP_ROOT)/rtl/idscp.f
export VERILOG_FILES        := $(shell $(IDSCP_FLIST))
export VERILOG_INCLUDE_DIRS := $(shell $(IDSCP_FLIST) --incdirs)
export VERILOG_DEFINES       = -D SYNTHESIS

# Synthesis: the slang front end reads the SystemVerilog; the generic Yosys script runs without
# its own ABC pass (the flow maps with ABC once, to the liberty cells, against the clock period
# given here because the SDC files set their periods through Tcl variables).
export SYNTH_HDL_FRONTEND     = slang
export SYNTH_ARGS             = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 2500
export ADDER_MAP_FILE        :=

# Corners: synthesis and the single-corner reports at the slow corner; the layout steps time
# both the slow (WC) and the fast (BC) corner.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros that the asap7 RAM wrappers may instantiate (syn/ram/idscp_ram_macro_pkg.sv).
IDSCP_MACROS = \
  fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 fakeram7_64x256 \
  fakeram7_256x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeram_256x64 fakeram_256x128 fakeram_512x8 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(IDSCP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(IDSCP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Floorplan and placement (make pnr).
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55
# Hold repair aims 20 ps above the constraint: the flow repairs hold after clock-tree synthesis
# and global routing with parasitics estimated from placement and global routes, and the
# detailed routes' parasitics then moved registered outputs of idscp_axi_mgr by a few ps below
# it (-2.7 ps at BC, a flop straight into err_o); the margin keeps the final check positive.
export HOLD_SLACK_MARGIN ?= 20
export MACRO_PLACE_HALO  = 2 2

# Macros with no GDS in the platform: the fakeram and fakeregfile macros are abstract views,
# so the final merge keeps them empty instead of failing.
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*

# Steps before clock-tree synthesis time data pins only (syn/pre_cts.tcl gives the reason).
export PRE_FLOORPLAN_TCL     = $(IDSCP_ROOT)/syn/pre_cts.tcl
export PRE_GLOBAL_PLACE_TCL  = $(IDSCP_ROOT)/syn/pre_cts.tcl
export PRE_DETAIL_PLACE_TCL  = $(IDSCP_ROOT)/syn/pre_cts.tcl

# Setup and hold slack per corner as metrics, for the release table (syn/pnr_corners.tcl).
export POST_FINAL_REPORT_TCL = $(IDSCP_ROOT)/syn/pnr_corners.tcl

# The machine is shared: at most four cores for the flow's multi-threaded steps.
export NUM_CORES ?= 4

ifneq ($(strip $(IDSCP_UNIT)),)
  -include $(IDSCP_ROOT)/syn/units/$(IDSCP_UNIT).mk
endif
