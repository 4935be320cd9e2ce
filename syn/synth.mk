# Idaho-SCP synthesis and layout targets (asap7, OpenROAD-flow-scripts in $(FLOW_HOME)).
# Included by the top Makefile; run from the repository root.
#
#   make synth                     idscp_top in server-main: Yosys synthesis, then OpenSTA
#                                  setup timing at the slow corner with syn/idscp.sdc
#   make synth UNIT=<module>       one unit alone, clk_i at 2500 ps (syn/unit.sdc)
#   make synth SYN_CFG=bringup-min the same in the other configuration
#   make pnr [UNIT=<module>]       the whole flow in bringup-min (idscp_top by default), then
#                                  the sign-off checks (no DRC, no negative slack at WC, BC)
#
# Reports go to build/synth/: <design>-<config>.rpt (cells, area, timing) and
# <design>-<config>.timing.rpt for synth, <design>-bringup-min.pnr.rpt for pnr; the flow's
# own files sit under build/synth/{logs,objects,reports,results}/asap7/<design>/<config>/.
# Every target fails when a tool, a step or a report section is missing.

SYN_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
SYN_ROOT  := $(abspath $(SYN_DIR)/..)
SYN_BUILD := $(SYN_ROOT)/build/synth
SYN_CFG   ?= server-main
UNIT      ?=
NUM_CORES ?= 4

SYN_DESIGN  = $(if $(strip $(UNIT)),$(UNIT),idscp_top)
SYN_RPT     = $(SYN_BUILD)/$(SYN_DESIGN)-$(SYN_CFG)
SYN_PNR_RPT = $(SYN_BUILD)/$(SYN_DESIGN)-bringup-min.pnr.rpt

# $(call syn_orfs,<config>,<unit>): the flow's make for one design and configuration.
syn_orfs = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk WORK_HOME=$(SYN_BUILD) \
  IDSCP_ROOT=$(SYN_ROOT) IDSCP_CFG=$(1) IDSCP_UNIT=$(2) NUM_CORES=$(NUM_CORES)

# $(call syn_dir,<kind>,<design>,<config>): a flow folder (logs, reports, results).
syn_dir = $(SYN_BUILD)/$(1)/asap7/$(2)/$(3)

.PHONY: synth pnr syn-tools

syn-tools:
	@test -n "$(FLOW_HOME)" -a -d "$(FLOW_HOME)/platforms/asap7" || \
	  { echo "synth: set FLOW_HOME to the OpenROAD-flow-scripts flow folder"; exit 1; }
	@for t in yosys openroad sta python3; do \
	  command -v $$t >/dev/null || { echo "synth: $$t not found"; exit 1; }; \
	done

# Synthesis, then setup timing at WC; report.py fails on a missing report or section.
synth: syn-tools
	@mkdir -p $(SYN_BUILD)
	@rm -f $(SYN_RPT).rpt $(SYN_RPT).timing.rpt
	$(call syn_orfs,$(SYN_CFG),$(UNIT)) synth
	$(call syn_orfs,$(SYN_CFG),$(UNIT)) run RUN_SCRIPT=$(SYN_ROOT)/syn/sta.tcl \
	  RUN_LOG_NAME_STEM=1_4_sta_wc OPENROAD_EXE=$$(command -v sta) \
	  IDSCP_TIMING_RPT=$(SYN_RPT).timing.rpt
	python3 $(SYN_DIR)/report.py synth \
	  $(call syn_dir,reports,$(SYN_DESIGN),$(SYN_CFG))/synth_stat.txt \
	  $(SYN_RPT).timing.rpt > $(SYN_RPT).rpt; \
	 status=$$?; cat $(SYN_RPT).rpt; exit $$status

# The whole layout flow for bringup-min (idscp_top, or one unit with UNIT=<module>: a release
# may lay out a design past 40,000 cells unit by unit), then the checks a release needs.
pnr: syn-tools
	@mkdir -p $(SYN_BUILD)
	@rm -f $(SYN_PNR_RPT)
	$(call syn_orfs,bringup-min,$(UNIT)) finish
	python3 $(SYN_DIR)/report.py pnr $(call syn_dir,logs,$(SYN_DESIGN),bringup-min) \
	  $(call syn_dir,reports,$(SYN_DESIGN),bringup-min) > $(SYN_PNR_RPT); \
	 status=$$?; cat $(SYN_PNR_RPT); exit $$status
