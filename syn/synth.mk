# Idaho-SCP synthesis and layout targets (asap7, OpenROAD-flow-scripts in $(FLOW_HOME)).
# Included by the top Makefile; run from the repository root.
#
#   make synth                     idscp_top in server-main: Yosys synthesis, then OpenSTA
#                                  setup timing at the slow corner with syn/idscp.sdc, and
#                                  the triplication check on the netlist (syn-tmr)
#   make synth UNIT=<module>       one unit alone, clk_i at 2500 ps (syn/unit.sdc)
#   make synth SYN_CFG=bringup-min the same in the other configuration
#   make pnr [UNIT=<module>]       the whole flow in bringup-min for every unit of the top
#                                  (PNR_UNITS) or one, then the sign-off table (no DRC, no
#                                  negative setup or hold slack at WC and BC, every net routed)
#
# Reports go to build/synth/: <design>-<config>.rpt (cells, area, timing) and
# <design>-<config>.timing.rpt for synth, pnr-bringup-min.rpt (the table) for pnr; the flow's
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
	@rm -f $(SYN_RPT).rpt $(SYN_RPT).timing.rpt $(SYN_RPT).tmr.rpt
	$(call syn_orfs,$(SYN_CFG),$(UNIT)) synth
	$(call syn_orfs,$(SYN_CFG),$(UNIT)) run RUN_SCRIPT=$(SYN_ROOT)/syn/sta.tcl \
	  RUN_LOG_NAME_STEM=1_4_sta_wc OPENROAD_EXE=$$(command -v sta) \
	  IDSCP_TIMING_RPT=$(SYN_RPT).timing.rpt
	$(MAKE) --no-print-directory syn-tmr UNIT=$(UNIT) SYN_CFG=$(SYN_CFG)
	python3 $(SYN_DIR)/report.py synth \
	  $(call syn_dir,reports,$(SYN_DESIGN),$(SYN_CFG))/synth_stat.txt \
	  $(SYN_RPT).timing.rpt $(SYN_RPT).tmr.rpt > $(SYN_RPT).rpt; \
	 status=$$?; cat $(SYN_RPT).rpt; exit $$status

# Triplication on the flow's mapped netlist (syn/check_tmr.py): the RTL read with the synthesis
# file list names the triplicated registers, the flow's netlist (1_2_yosys.v, read back with the
# liberty views) is checked. Its report is a section of the synth report.
SYN_NLDM     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS     = $(foreach k,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
  $(SYN_NLDM)/asap7sc7p5t_$(k)) $(wildcard $(SYN_NLDM)/fakeram*.lib $(SYN_NLDM)/fakeregfile*.lib)
SYN_MACROS   = $(basename $(notdir $(wildcard $(SYN_ROOT)/syn/ram/models/fake*.sv)))
SYN_CFG_NAME = $(if $(filter bringup-min,$(SYN_CFG)),BringupMin,ServerMain)
SYN_CFG_ID   = $(if $(filter bringup-min,$(SYN_CFG)),1,0)
SYN_PARAM    = $(if $(strip $(UNIT)),-G Cfg=idscp_cfg_pkg::$(SYN_CFG_NAME),-G Config=$(SYN_CFG_ID))
SYN_TMR_OPT  = $(if $(filter idscp_ctrl_core,$(SYN_DESIGN)),--all-flops)

.PHONY: syn-tmr
syn-tmr:
	@for f in $(SYN_LIBS); do test -f $$f || { echo "synth: missing liberty $$f"; exit 1; }; done
	@cd $(SYN_ROOT) && python3 syn/flist.py --incdirs --swap rtl/common/ram.f=syn/ram/ram.f \
	  --swap rtl/common/vote.f=syn/cells/vote.f rtl/idscp.f | sed 's/^/+incdir+/' \
	  > $(SYN_RPT).f && python3 syn/flist.py --swap rtl/common/ram.f=syn/ram/ram.f \
	  --swap rtl/common/vote.f=syn/cells/vote.f rtl/idscp.f >> $(SYN_RPT).f && \
	  realpath syn/ram/models/fake*.sv >> $(SYN_RPT).f
	yosys -q -l $(SYN_RPT).tmr_rtl.log -p "read_liberty -lib $(SYN_LIBS); \
	  read_slang -D SYNTHESIS --top $(SYN_DESIGN) $(SYN_PARAM) -F $(SYN_RPT).f \
	  $(foreach m,$(SYN_MACROS),--blackboxed-module $(m)); hierarchy -check -top $(SYN_DESIGN); \
	  proc; opt_clean; write_json $(SYN_RPT).rtl.json"
	yosys -q -l $(SYN_RPT).tmr_net.log -p "read_liberty -lib $(SYN_LIBS); \
	  read_verilog $(call syn_dir,results,$(SYN_DESIGN),$(SYN_CFG))/1_2_yosys.v; \
	  hierarchy -check -top $(SYN_DESIGN); write_json $(SYN_RPT).net.json"
	python3 $(SYN_ROOT)/syn/check_tmr.py $(SYN_TMR_OPT) $(SYN_RPT).rtl.json $(SYN_RPT).net.json \
	  $(SYN_DESIGN) > $(SYN_RPT).tmr.rpt || true
	@grep -E "in all|^TMR check" $(SYN_RPT).tmr.rpt || true

# The layout of bringup-min, unit by unit (the whole top is past the 40,000 cells up to which
# a single layout is asked for): every unit of idscp_top once, the compute core as its two
# sub-units, and the top level's own cells: idscp_top_glue (reset synchronizers, the top's
# crossings, voter-event and status registers) and the two cells the top instantiates beside
# it (the target-side tag echo, once for its six instances, and the fetch-enable
# synchronizer). Each unit runs the whole flow with syn/unit.sdc, one unit at a time (a layout
# of 40,000 cells takes about 15 GB); report.py reads each unit's reports into one row, and the
# table fails when any unit misses a check. UNIT=<module> lays out that unit alone.
PNR_UNITS ?= idscp_top_glue idscp_periph_tag_echo idscp_sync_2ff_tmr \
  idscp_ctrl_core idscp_tcm idscp_tcm_port_mux idscp_axi_sub idscp_periph_xbar \
  idscp_sysctrl idscp_hrc idscp_ctq idscp_wdt idscp_emu idscp_intc idscp_dbg \
  idscp_cmp_frontend idscp_cmp_pipeline idscp_icache idscp_lsu idscp_axi_mgr
PNR_LIST  = $(if $(strip $(UNIT)),$(UNIT),$(PNR_UNITS))
PNR_ROWS  = $(SYN_BUILD)/pnr-bringup-min.rows
PNR_TABLE = $(SYN_BUILD)/pnr-bringup-min.rpt

pnr: syn-tools
	@mkdir -p $(SYN_BUILD)
	@rm -f $(PNR_ROWS) $(PNR_TABLE)
	@for u in $(PNR_LIST); do \
	  echo "pnr: $$u (bringup-min)"; \
	  $(call syn_orfs,bringup-min,$$u) finish > $(SYN_BUILD)/pnr-$$u.log 2>&1; \
	  status=$$?; \
	  if [ $$status -ne 0 ]; then \
	    printf '%s\t-\t-\t-\t-\t-\t-\t-\t-\tflow failed (pnr-%s.log)\n' $$u $$u >> $(PNR_ROWS); \
	    continue; \
	  fi; \
	  row=$$(python3 $(SYN_DIR)/report.py pnr $(call syn_dir,logs,$$u,bringup-min) \
	    $(call syn_dir,reports,$$u,bringup-min)); \
	  printf '%s\t%s\n' $$u "$$row" >> $(PNR_ROWS); \
	done
	python3 $(SYN_DIR)/report.py pnr-table $(PNR_ROWS) > $(PNR_TABLE); \
	 status=$$?; cat $(PNR_TABLE); exit $$status

# The netlist check from X (dv/tb/netlist/tb_netlist_x.sv) on the flow's netlist of idscp_top
# in SYN_CFG (run make synth SYN_CFG=... first): Icarus Verilog with the platform's asap7 cell
# models, read where they lie under $(FLOW_HOME), and the macro models of syn/ram/models.
# Fails when a control output is unknown in any cycle after reset, or when the simulation does
# not end with its result line.
NETX_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETX_CELLS   = $(foreach k,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 \
  SEQ_RVT_TT_220101 SIMPLE_RVT_TT_201020,$(NETX_STDCELL)/asap7sc7p5t_$(k).v)
NETX_HARTS   = $(if $(filter bringup-min,$(SYN_CFG)),2,4)
NETX_IRQS    = $(if $(filter bringup-min,$(SYN_CFG)),16,64)
NETX_DIR     = $(SYN_BUILD)/netlist-x-$(SYN_CFG)

.PHONY: netlist-x
netlist-x: syn-tools
	@command -v iverilog >/dev/null || { echo "netlist-x: iverilog not found"; exit 1; }
	@for f in $(NETX_CELLS) $(call syn_dir,results,idscp_top,$(SYN_CFG))/1_2_yosys.v; do \
	  test -f $$f || { echo "netlist-x: missing $$f"; exit 1; }; done
	@mkdir -p $(NETX_DIR)
	iverilog -g2012 -o $(NETX_DIR)/tb.vvp -s tb_netlist_x \
	  -P tb_netlist_x.NumHarts=$(NETX_HARTS) -P tb_netlist_x.NumIrqSrc=$(NETX_IRQS) \
	  $(SYN_ROOT)/dv/tb/netlist/tb_netlist_x.sv \
	  $(call syn_dir,results,idscp_top,$(SYN_CFG))/1_2_yosys.v $(NETX_CELLS) \
	  $(SYN_ROOT)/syn/ram/models/fake*.sv > $(NETX_DIR)/build.log 2>&1 || \
	  { tail -20 $(NETX_DIR)/build.log; exit 1; }
	vvp -n $(NETX_DIR)/tb.vvp > $(NETX_DIR)/sim.log 2>&1; \
	 grep -E "^NETLIST X" $(NETX_DIR)/sim.log; grep -q "^NETLIST X CHECK PASSED" $(NETX_DIR)/sim.log

# One top-level test on the flow's netlist (dv/tb/netlist/tb_netlist_boot.sv): the program
# dv/tests/cases/netlist_boot.S, assembled for the control core, is boot-loaded through the AXI4
# subordinate and run from X; fails unless the test ends with its PASSED line.
NETB_DIR = $(SYN_BUILD)/netlist-boot-$(SYN_CFG)
NETB_CC  = riscv64-unknown-elf-gcc -march=rv32e -mabi=ilp32e -nostdlib -nostartfiles -Ttext=0

.PHONY: netlist-boot
netlist-boot: syn-tools
	@command -v iverilog >/dev/null || { echo "netlist-boot: iverilog not found"; exit 1; }
	@for f in $(NETX_CELLS) $(call syn_dir,results,idscp_top,$(SYN_CFG))/1_2_yosys.v; do \
	  test -f $$f || { echo "netlist-boot: missing $$f"; exit 1; }; done
	@mkdir -p $(NETB_DIR)
	$(NETB_CC) -o $(NETB_DIR)/prog.elf $(SYN_ROOT)/dv/tests/cases/netlist_boot.S
	riscv64-unknown-elf-objcopy -O binary $(NETB_DIR)/prog.elf $(NETB_DIR)/prog.bin
	od -An -tx4 -v $(NETB_DIR)/prog.bin | tr -s ' ' '\n' | grep -v '^$$' > $(NETB_DIR)/prog.hex
	iverilog -g2012 -o $(NETB_DIR)/tb.vvp -s tb_netlist_boot \
	  -P tb_netlist_boot.NumHarts=$(NETX_HARTS) -P tb_netlist_boot.NumIrqSrc=$(NETX_IRQS) \
	  -P tb_netlist_boot.ProgWords=$$(wc -l < $(NETB_DIR)/prog.hex) \
	  $(SYN_ROOT)/dv/tb/netlist/tb_netlist_boot.sv \
	  $(call syn_dir,results,idscp_top,$(SYN_CFG))/1_2_yosys.v $(NETX_CELLS) \
	  $(SYN_ROOT)/syn/ram/models/fake*.sv > $(NETB_DIR)/build.log 2>&1 || \
	  { tail -20 $(NETB_DIR)/build.log; exit 1; }
	vvp -n $(NETB_DIR)/tb.vvp +prog=$(NETB_DIR)/prog.hex > $(NETB_DIR)/sim.log 2>&1; \
	 grep -E "^NETLIST BOOT|^netlist-boot" $(NETB_DIR)/sim.log; \
	 grep -q "^NETLIST BOOT TEST PASSED" $(NETB_DIR)/sim.log
