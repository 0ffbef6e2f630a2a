# Synthesis of one shipped configuration with the OpenROAD flow scripts (ORFS), included by the
# top-level Makefile.
#   make synth CONFIG=rfctl          the whole configuration, flattened
#   make synth CONFIG=rfctl HIER=1   the whole configuration, the units and other large
#                                    modules kept: cells and area per unit
#   make synth CONFIG=bbdfe          unit by unit (syn/synth_units.sh): each unit of the
#                                    configuration synthesized and timed as its own top
# SYNTH_FLOW=whole or units overrides the configuration's default (rfctl whole, bbdfe units).
# UNIT_JOBS=2 runs two units at a time in the unit-by-unit flow (default one), sharing JOBS.
# Runs the flow's synthesis step (Yosys with the slang frontend, ASAP7, syn/config_$(CONFIG).mk
# and syn/dnb_d2d.sdc) and its post-synthesis timing report, nothing after it. Needs FLOW_HOME
# (the ORFS "flow" folder). Results: $(BUILD)/synth/<run>/{logs,reports,results,objects};
# NUM_CORES of the flow is JOBS. See syn/README.rst.

CONFIG ?= rfctl
SYNTH_CONFIGS := rfctl bbdfe
# HIER=1: keep the units (KEEP_DEPTH=1; 2 keeps their submodules too, syn/keep_units.tcl) and
# every other module of at least SYNTH_KEEP_SIZE NAND2 equivalents as modules of the netlist
# (ORFS SYNTH_HIERARCHICAL), so that synth_stat.txt gives cells and area per unit and submodule;
# the same mapping as the flat run otherwise, but no optimization across the kept boundaries (a
# constant fed into a kept module is not folded: with KEEP_DEPTH=2 the register read mux keeps
# its whole read map). Its own work folder. The size rule alone kept none of the units of
# RF-control (it kept the adapter LSM, the CRC checkers, the crossing FIFOs and the macro tiles).
HIER ?= 0
SYNTH_KEEP_SIZE ?= 1000
KEEP_DEPTH ?= 1
SYNTH_WORK = $(abspath $(BUILD))/synth/$(CONFIG)$(if $(filter 1,$(HIER)),_hier)
SYNTH_HIER_ARGS = $(if $(filter 1,$(HIER)),SYNTH_HIERARCHICAL=1 \
  SYNTH_MINIMUM_KEEP_SIZE=$(SYNTH_KEEP_SIZE) \
  SYNTH_CANONICALIZE_TCL=$(abspath syn/keep_units.tcl) DNB_KEEP_DEPTH=$(KEEP_DEPTH))
SYNTH_DESIGN = dnb_d2d_$(CONFIG)
SYNTH_REPORTS = $(SYNTH_WORK)/reports/asap7/$(SYNTH_DESIGN)/base

# Units of the unit-by-unit flow: name=instance path below the configuration's top. Every unit
# of dnb_d2d_top is listed once in SYNTH_ALL_UNITS, and top=u_top is the top's own logic (reset
# synchronizers, crossing-reset gates, event merges, status and error-report assembly), cut out
# by syn/top_extract.tcl. SYNTH_UNITS, the units a run takes, may be set to some of them on the
# command line; DNB_ALL_UNITS tells the flow every unit whichever of them a run takes, so that
# the top's own logic and the budget check never take in a unit left out of the run. It must
# not follow SYNTH_UNITS: a command-line value of SYNTH_UNITS overrides every assignment of it.
SYNTH_ALL_UNITS := tx_bridge=u_top.u_tx_bridge rx_bridge=u_top.u_rx_bridge \
  packer=u_top.u_packer unpacker=u_top.u_unpacker adapter=u_top.u_adapter \
  phy_tx=u_top.u_phy_tx phy_rx=u_top.u_phy_rx ltsm=u_top.u_ltsm sideband=u_top.u_sideband \
  regs=u_top.u_regs top=u_top
SYNTH_UNITS = $(SYNTH_ALL_UNITS)
export DNB_ALL_UNITS = $(SYNTH_ALL_UNITS)
SYNTH_FLOW_rfctl = whole
SYNTH_FLOW_bbdfe = units
SYNTH_FLOW ?= $(SYNTH_FLOW_$(CONFIG))
UNIT_JOBS ?= 1

# Layout (make pnr CONFIG=rfctl): the units of PNR_UNITS one after the other, each synthesized as
# in the unit-by-unit flow and taken through floorplan, placement, clock-tree synthesis and
# routing (syn/pnr_units.sh); the table of syn/pnr_table.sh at the end, and a FAIL for any unit
# with a negative slack at either corner, a router DRC violation or an unrouted net. Not part of
# the per-landing CI (each unit takes up to about an hour).
# make pnr-report: the layout summary (syn/pnr_report.tcl: the routed design, its extracted
# parasitics, syn/dnb_d2d.sdc as it is now) made again for every unit of PNR_UNITS that has a
# routed design in BUILD, and the table; no layout step runs. Signs off routed units under
# constraints changed after their layout.
PNR_UNITS ?= $(SYNTH_UNITS)

.PHONY: synth pnr pnr-report

synth:
	@test -n "$(filter $(CONFIG),$(SYNTH_CONFIGS))" \
	  || { echo "FAIL synth: CONFIG must be one of: $(SYNTH_CONFIGS)"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FAIL synth: FLOW_HOME does not point to the ORFS flow folder"; exit 1; }
ifeq ($(SYNTH_FLOW),units)
	FLOW_HOME=$(FLOW_HOME) UNIT_JOBS=$(UNIT_JOBS) \
	  syn/synth_units.sh $(CONFIG) $(BUILD) $(JOBS) $(SYNTH_UNITS)
else ifeq ($(SYNTH_FLOW),whole)
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config_$(CONFIG).mk) \
	  WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(JOBS) $(SYNTH_HIER_ARGS) synth synth-report
	@grep -E '^ +[0-9.]+ +[0-9.E+-]* *cells$$|Chip area' $(SYNTH_REPORTS)/synth_stat.txt | tail -n 2
	@grep -E '^(tns max|wns max|worst slack max) ' $(SYNTH_REPORTS)/1_Post_synthesis.rpt
ifeq ($(HIER),1)
	@syn/hier_table.py $(SYNTH_REPORTS)/synth_stat.txt
endif
else
	@echo "FAIL synth: SYNTH_FLOW must be whole or units"; exit 1
endif

pnr:
	@test -n "$(filter $(CONFIG),$(SYNTH_CONFIGS))" \
	  || { echo "FAIL pnr: CONFIG must be one of: $(SYNTH_CONFIGS)"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FAIL pnr: FLOW_HOME does not point to the ORFS flow folder"; exit 1; }
	FLOW_HOME=$(FLOW_HOME) syn/pnr_units.sh $(CONFIG) $(BUILD) $(JOBS) $(PNR_UNITS)

pnr-report:
	@test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FAIL pnr-report: FLOW_HOME does not point to the ORFS flow folder"; exit 1; }
	FLOW_HOME=$(FLOW_HOME) syn/pnr_units.sh --report-only $(CONFIG) $(BUILD) $(JOBS) $(PNR_UNITS)
