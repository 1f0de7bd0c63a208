# make synth and make pnr: OpenROAD-flow-scripts on IHP SG13G2, not part of CI. synth stops
# after synthesis of usher_demod; pnr takes usher_demod and usher_mod to a routed layout and
# checks its reports. Included by the project Makefile; also runs alone (make -f flow/flow.mk).

ifndef ROOT
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif
BUILD ?= $(ROOT)/build
PYTHON ?= python3
FLOW_HOME ?= $(error FLOW_HOME must point to the flow folder of OpenROAD-flow-scripts)

FLOW_WORK = $(BUILD)/flow
# Other builds share the machine, so the flow gets three threads unless told otherwise.
FLOW_CORES ?= 3
FLOW_RESULTS = $(FLOW_WORK)/results/ihp-sg13g2/$(1)/base
FLOW_REPORTS = $(FLOW_WORK)/reports/ihp-sg13g2/$(1)/base
FLOW_LOGS = $(FLOW_WORK)/logs/ihp-sg13g2/$(1)/base

# $(1): the block's flow/ settings folder. TMPDIR=/tmp: Yosys's ABC step hangs with a
# temporary folder elsewhere.
ORFS_FOR = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(1)/config.mk WORK_HOME=$(FLOW_WORK) NUM_CORES=$(FLOW_CORES)
ORFS = $(call ORFS_FOR,$(ROOT)/flow)
ORFS_MOD = $(call ORFS_FOR,$(ROOT)/flow/usher_mod)

# The flow tracks only the files of VERILOG_FILES; an edit of an include file, the file
# list, the settings or the constraints starts the block's flow from scratch through its
# stamp.
FLOW_INPUTS = $(wildcard $(ROOT)/rtl/*.v $(ROOT)/rtl/*.vh) $(ROOT)/rtl/usher_demod.f \
	$(ROOT)/flow/config.mk $(ROOT)/flow/constraint.sdc $(ROOT)/flow/pdn.tcl $(ROOT)/flow/fastroute.tcl
FLOW_STAMP = $(FLOW_WORK)/synth_inputs.stamp
MOD_FLOW_INPUTS = $(wildcard $(ROOT)/rtl/*.v $(ROOT)/rtl/*.vh) $(ROOT)/rtl/usher_mod.f \
	$(ROOT)/flow/usher_mod/config.mk $(ROOT)/flow/usher_mod/constraint.sdc
MOD_FLOW_STAMP = $(FLOW_WORK)/usher_mod_inputs.stamp

$(FLOW_STAMP): $(FLOW_INPUTS)
	$(ORFS) clean_all
	mkdir -p $(FLOW_WORK)
	touch $@

$(MOD_FLOW_STAMP): $(MOD_FLOW_INPUTS)
	$(ORFS_MOD) clean_all
	mkdir -p $(FLOW_WORK)
	touch $@

.PHONY: synth
synth: $(FLOW_STAMP)
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(ROOT)/flow/synth_report.tcl RUN_LOG_NAME_STEM=usher_synth_report

# pnr: each block through the stock flow to its finish step (floorplan, placement, clock
# tree, global and detailed routing, parasitic extraction), then flow/pnr_report.tcl times
# the routed netlist at both corners and flow/check_pnr.py fails on any miss in the reports.
.PHONY: pnr pnr-demod pnr-mod pnr-check-demod pnr-check-mod
pnr:
	@$(MAKE) --no-print-directory -k -f $(ROOT)/Makefile BUILD=$(BUILD) pnr-demod pnr-mod \
	    && echo "PASS pnr: usher_demod and usher_mod" \
	    || { echo "FAIL pnr: see the FAIL lines above"; exit 1; }

pnr-demod: $(FLOW_STAMP)
	$(ORFS) finish
	@$(MAKE) --no-print-directory -f $(ROOT)/Makefile BUILD=$(BUILD) pnr-check-demod

pnr-mod: $(MOD_FLOW_STAMP)
	$(ORFS_MOD) finish
	@$(MAKE) --no-print-directory -f $(ROOT)/Makefile BUILD=$(BUILD) pnr-check-mod

# The checks alone, on the reports of the last flow run.
pnr-check-demod:
	$(ORFS) run RUN_SCRIPT=$(ROOT)/flow/pnr_report.tcl RUN_LOG_NAME_STEM=usher_pnr_report
	$(PYTHON) $(ROOT)/flow/check_pnr.py usher_demod $(call FLOW_REPORTS,usher_demod) \
	    $(call FLOW_LOGS,usher_demod)

pnr-check-mod:
	$(ORFS_MOD) run RUN_SCRIPT=$(ROOT)/flow/pnr_report.tcl RUN_LOG_NAME_STEM=usher_pnr_report
	$(PYTHON) $(ROOT)/flow/check_pnr.py usher_mod $(call FLOW_REPORTS,usher_mod) \
	    $(call FLOW_LOGS,usher_mod)
