# Gate-level simulation in Icarus of the netlists that make synth and make pnr leave in the
# flow folder, and the power acceptance on the routed one. Not in TESTS (make test) and not in
# CI: these targets run after make pnr and need PDK_ROOT and FLOW_HOME.
#   gls-synth, gls-routed  tests/cases/gls_smoke.json in tb_top on the synthesized or routed
#                          netlist
#   gls-xprop              reset from X on both netlists: control outputs known after reset
#   power                  two runs on the routed netlist, VCD activity, flow/power.tcl

GLS_BUILD := $(BUILD)/gls
GLS_FLOW_RESULTS = $(BUILD)/flow/results/ihp-sg13g2/usher_demod/base
GLS_NETLIST_synth = $(GLS_FLOW_RESULTS)/1_2_yosys.v
GLS_NETLIST_routed = $(GLS_FLOW_RESULTS)/6_final.v
GLS_PDK = $(or $(PDK_ROOT),$(error PDK_ROOT must point to the folder that holds ihp-sg13g2))
GLS_CELLS = $(addprefix $(GLS_PDK)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/, \
	sg13g2_stdcell.v sg13g2_udp.v)
GLS_SRAM = $(addprefix $(GLS_PDK)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/, \
	RM_IHPSG13_1P_4096x16_c3_bm_bist.v RM_IHPSG13_1P_core_behavioral_bm_bist.v)
GLS_TB_SOURCES := $(sort $(wildcard $(ROOT)/tests/top/tb_*.sv))
GLS_SHELL := $(ROOT)/tests/gls/usher_demod_gls.sv
GLS_XCHECK := $(ROOT)/tests/gls/gls_xcheck.sv
GLS_XPROP_TB := $(ROOT)/tests/gls/tb_gls_xprop.sv
GLS_WINDOW := $(ROOT)/tests/gls/gls_power_window.sv
# Cell timing is not simulated (-gno-specify: zero-delay cells, no timing checks); the
# SRAM model's FUNCTIONAL body is the one without timing checks.
GLS_IVERILOG = $(IVERILOG) -gno-specify -DFUNCTIONAL -I$(RTL_INCDIR)
# Icarus speed on the synthesized netlist, shared 8-core machine: gls_smoke (one sample every
# 8 cycles) 230 to 930 cycles a second by load, 4 to 15 minutes; the eight-channel power run
# (one sample every 2 cycles, VCD open for half of it) about 100 cycles a second, 7 minutes
# for 40,000 cycles, the one-channel run under a minute. The routed netlist adds the clock
# tree and repair buffers and runs slower; the limit leaves room for a loaded machine.
GLS_TIMEOUT ?= 10800
# Power runs: the VCD window opens GLS_POWER_START cycles after the start, once the loops
# of the enabled channels left their initial values, and is GLS_POWER_CYCLES long in both
# runs: 16 bit periods at 64 kbit/s (1,250 cycles each), 32 loop updates per channel, while
# the channels still acquire. The activity repeats with the 16-cycle multiplexer frame and
# the half-bit strobes, so a window of a few bit periods already samples it fairly; the
# default is kept because the runs take minutes, not hours, at this length.
GLS_POWER_START ?= 20000
GLS_POWER_CYCLES ?= 20000
GLS_POWER_SCENARIOS := eight one

.PHONY: gls-synth gls-routed gls-xprop gls-xprop-synth gls-xprop-routed power
.PRECIOUS: $(GLS_BUILD)/%/expected.txt $(GLS_BUILD)/%/usher_demod_netlist.v

# The netlist's top module is renamed so that tests/gls/usher_demod_gls.sv, which carries
# the RTL's name, parameters and ports, can wrap it.
$(GLS_BUILD)/%/usher_demod_netlist.v: FORCE_GLS_NETLIST
	@mkdir -p $(dir $@)
	@test -f $(GLS_NETLIST_$*) || { echo "FAIL gls-$*: no netlist $(GLS_NETLIST_$*);" \
	    "run make $(if $(filter synth,$*),synth,pnr) first"; exit 1; }
	@sed 's/^module usher_demod\([ (]\)/module usher_demod_netlist\1/' $(GLS_NETLIST_$*) > $@.tmp
	@test "$$(grep -c '^module usher_demod_netlist[ (]' $@.tmp)" = 1 \
	    || { echo "FAIL gls-$*: no single usher_demod module in $(GLS_NETLIST_$*)"; exit 1; }
	@cmp -s $@.tmp $@ && rm $@.tmp || mv $@.tmp $@

.PHONY: FORCE_GLS_NETLIST
FORCE_GLS_NETLIST:

# Icarus parses the cells' specify blocks even with -gno-specify and says "sorry" for each
# ifnone edge path (about 40 lines); they are left out of the output.
define GLS_COMPILE
	@set -o pipefail; $(GLS_IVERILOG) $(1) 2>&1 \
	    | { grep -v 'sorry: ifnone with an edge-sensitive path is not supported' || true; }
endef

$(GLS_BUILD)/%/tb_top.vvp: $(GLS_BUILD)/%/usher_demod_netlist.v $(GLS_SHELL) $(GLS_XCHECK) \
    $(GLS_WINDOW) $(GLS_TB_SOURCES)
	$(call GLS_COMPILE,-s tb_top -s gls_xcheck -s gls_power_window -o $@ $(GLS_CELLS) \
	    $(GLS_SRAM) $< $(GLS_SHELL) $(GLS_TB_SOURCES) $(GLS_XCHECK) $(GLS_WINDOW))

$(GLS_BUILD)/%/tb_gls_xprop.vvp: $(GLS_BUILD)/%/usher_demod_netlist.v $(GLS_SHELL) \
    $(GLS_XCHECK) $(GLS_XPROP_TB)
	$(call GLS_COMPILE,-DGLS_DUT=tb_gls_xprop.u_dut -s tb_gls_xprop -s gls_xcheck -o $@ \
	    $(GLS_CELLS) $(GLS_SRAM) $< $(GLS_SHELL) $(GLS_XPROP_TB) $(GLS_XCHECK))

# Stimulus and model frames of tests/cases/gls_<scenario>.json (the power runs).
$(GLS_BUILD)/%/expected.txt: $(ROOT)/tests/cases/gls_%.json $(wildcard $(ROOT)/tests/model/*.py)
	@mkdir -p $(dir $@)
	$(PYTHON) $(ROOT)/tests/model/usher_stim.py stim $< $(dir $@)
	$(PYTHON) $(ROOT)/tests/model/usher_stim.py expect $(dir $@)

# $(1): status name, then the command; fails the target unless the run's verdict is PASS.
define GLS_RUN
	@TEST_TIMEOUT=$(GLS_TIMEOUT) $(RUN_TEST) $(1) $(2)
	@grep -qx PASS $(RESULTS)/$(1).status \
	    || { echo "FAIL $(1): $$(cat $(RESULTS)/$(1).status), see $(RESULTS)/$(1).log"; exit 1; }
endef

gls-synth gls-routed: gls-%: $(GLS_BUILD)/%/tb_top.vvp $(GLS_BUILD)/smoke/expected.txt
	$(call GLS_RUN,gls_$*,$(VVP) -n $< $$(cat $(GLS_BUILD)/smoke/plusargs.txt))

gls-xprop: gls-xprop-synth gls-xprop-routed

gls-xprop-synth gls-xprop-routed: gls-xprop-%: $(GLS_BUILD)/%/tb_gls_xprop.vvp
	$(call GLS_RUN,gls_xprop_$*,$(VVP) -n $<)

# The window of the power runs as a prerequisite: a VCD dumped with other settings is run
# again, so that both runs always share one window.
$(GLS_BUILD)/power_window.txt: FORCE_GLS_NETLIST
	@mkdir -p $(dir $@)
	@echo "start=$(GLS_POWER_START) cycles=$(GLS_POWER_CYCLES)" > $@.tmp
	@cmp -s $@.tmp $@ && rm $@.tmp || mv $@.tmp $@

# Each power run stops at the end of its VCD window (gls_power_window.sv), which must be
# reached: a run that ends before it leaves no PASS line of gls_power_window. The VCD is
# written beside its name and moved there only when the run passed, so that a failed or
# interrupted run never leaves a VCD that make takes for done.
$(GLS_BUILD)/power_%.vcd: $(GLS_BUILD)/routed/tb_top.vvp $(GLS_BUILD)/power_%/expected.txt \
    $(GLS_BUILD)/power_window.txt
	@rm -f $@ $@.part
	$(call GLS_RUN,gls_power_$*,$(VVP) -n $< $$(cat $(GLS_BUILD)/power_$*/plusargs.txt) \
	    +vcd_file=$@.part +vcd_start=$(GLS_POWER_START) +vcd_cycles=$(GLS_POWER_CYCLES))
	@grep -q '^PASS gls_power_window' $(RESULTS)/gls_power_$*.log \
	    || { echo "FAIL gls_power_$*: the run ended before its VCD window closed"; exit 1; }
	@test -s $@.part || { echo "FAIL gls_power_$*: no VCD $@.part"; exit 1; }
	@mv $@.part $@

# Both windows must carry the same samples in the same cycles (gls_power_window's load line:
# sample count and slot sum); only the enables differ.
GLS_POWER_LOADS = $(foreach run,$(GLS_POWER_SCENARIOS),"$$(grep -h '^FIGURE gls_power_window_load' \
    $(RESULTS)/gls_power_$(run).log)")

power: $(addprefix $(GLS_BUILD)/power_,$(addsuffix .vcd,$(GLS_POWER_SCENARIOS)))
	@loads=($(GLS_POWER_LOADS)); \
	    if [ -z "$${loads[0]}" ] || [ "$${loads[0]}" != "$${loads[1]}" ]; then \
	        echo "FAIL power: the runs' windows differ in load: $${loads[*]}"; exit 1; fi; \
	    echo "power: both windows $${loads[0]#FIGURE gls_power_window_load }"
	USHER_POWER_SCOPE=tb_top/u_dut/u_netlist \
	    USHER_POWER_RUNS="$(foreach run,$(GLS_POWER_SCENARIOS),$(run) $(GLS_BUILD)/power_$(run).vcd)" \
	    $(ORFS) run RUN_SCRIPT=$(ROOT)/flow/power.tcl RUN_LOG_NAME_STEM=usher_power
