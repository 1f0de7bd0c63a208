# Gate-level simulation in Icarus of usher_mod's synthesized and routed netlists, as make pnr-mod
# leaves them in the flow folder. Not in TESTS (make test) and not in CI: these targets run
# after make pnr-mod and need PDK_ROOT and FLOW_HOME. Cell models, compile and run steps are
# tests/gls/gls.mk's.
#   gls-mod-synth, gls-mod-routed  tb_mod on the netlist with the gls-mod vectors of
#                                  tests/gls/gen_gls_mod.py (a few frames of every source)
#   gls-mod-xprop-synth, -routed   reset from X: control outputs known after reset
#   gls-mod                        all four

GLS_MOD_BUILD := $(BUILD)/gls_mod
GLS_MOD_FLOW_RESULTS = $(BUILD)/flow/results/ihp-sg13g2/usher_mod/base
GLS_MOD_NETLIST_synth = $(GLS_MOD_FLOW_RESULTS)/1_2_yosys.v
GLS_MOD_NETLIST_routed = $(GLS_MOD_FLOW_RESULTS)/6_final.v
GLS_MOD_SRAM = $(addprefix $(GLS_PDK)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/, \
	RM_IHPSG13_1P_256x16_c2_bm_bist.v RM_IHPSG13_1P_core_behavioral_bm_bist.v)
GLS_MOD_SHELL := $(ROOT)/tests/gls/usher_mod_gls.sv
GLS_MOD_XCHECK := $(ROOT)/tests/gls/gls_mod_xcheck.sv
GLS_MOD_XPROP_TB := $(ROOT)/tests/gls/tb_gls_mod_xprop.sv
GLS_MOD_TB := $(ROOT)/tests/mod/tb_mod.sv
GLS_MOD_GENERATOR := $(ROOT)/tests/gls/gen_gls_mod.py
GLS_MOD_VECTORS := $(GLS_MOD_BUILD)/vectors.txt
GLS_MOD_CHECKS := gls-mod-synth gls-mod-routed gls-mod-xprop-synth gls-mod-xprop-routed
# Icarus on the shared 8-core machine: the gls-mod vectors (521,000 cycles) took 43 to 110 s
# on the synthesized netlist and 53 s on the routed one, by load; the limit leaves room for a
# loaded machine.
GLS_MOD_TIMEOUT ?= 7200

.PHONY: gls-mod $(GLS_MOD_CHECKS) GLS_MOD_FORCE_NETLIST
.PRECIOUS: $(GLS_MOD_BUILD)/%/usher_mod_netlist.v $(GLS_MOD_VECTORS)

# The netlist's top module is renamed so that tests/gls/usher_mod_gls.sv, which carries the
# RTL's name, parameters and ports, can wrap it.
$(GLS_MOD_BUILD)/%/usher_mod_netlist.v: GLS_MOD_FORCE_NETLIST
	@mkdir -p $(dir $@)
	@test -f $(GLS_MOD_NETLIST_$*) || { echo "FAIL gls-mod: no $* netlist" \
	    "$(GLS_MOD_NETLIST_$*); run make pnr-mod first"; exit 1; }
	@sed 's/^module usher_mod\([ (]\)/module usher_mod_netlist\1/' $(GLS_MOD_NETLIST_$*) > $@.tmp
	@test "$$(grep -c '^module usher_mod_netlist[ (]' $@.tmp)" = 1 \
	    || { echo "FAIL gls-mod: no single usher_mod module in $(GLS_MOD_NETLIST_$*)"; exit 1; }
	@cmp -s $@.tmp $@ && rm $@.tmp || mv $@.tmp $@

GLS_MOD_FORCE_NETLIST:

$(GLS_MOD_BUILD)/%/tb_mod.vvp: $(GLS_MOD_BUILD)/%/usher_mod_netlist.v $(GLS_MOD_SHELL) \
    $(GLS_MOD_XCHECK) $(GLS_MOD_TB)
	$(call GLS_COMPILE,-s tb_mod -s gls_mod_xcheck -o $@ $(GLS_CELLS) $(GLS_MOD_SRAM) $< \
	    $(GLS_MOD_SHELL) $(GLS_MOD_TB) $(GLS_MOD_XCHECK)) \
	    || { echo "FAIL gls-mod-$*: the netlist bench does not compile"; exit 1; }

$(GLS_MOD_BUILD)/%/tb_gls_mod_xprop.vvp: $(GLS_MOD_BUILD)/%/usher_mod_netlist.v $(GLS_MOD_SHELL) \
    $(GLS_MOD_XCHECK) $(GLS_MOD_XPROP_TB)
	$(call GLS_COMPILE,-DGLS_MOD_DUT=tb_gls_mod_xprop.u_dut -s tb_gls_mod_xprop \
	    -s gls_mod_xcheck -o $@ $(GLS_CELLS) $(GLS_MOD_SRAM) $< $(GLS_MOD_SHELL) \
	    $(GLS_MOD_XPROP_TB) $(GLS_MOD_XCHECK)) \
	    || { echo "FAIL gls-mod-xprop-$*: the netlist bench does not compile"; exit 1; }

# Inputs of every cycle and the usher_mod model's outputs, at the default parameters.
$(GLS_MOD_VECTORS): $(GLS_MOD_GENERATOR) $(ROOT)/tests/mod/gen_mod_top.py \
    $(ROOT)/tests/mod/usher_mod_model.py $(ROOT)/tests/cases/mod_seeds.txt
	@mkdir -p $(dir $@)
	@$(PYTHON) $(GLS_MOD_GENERATOR) $@ gls-mod > $(GLS_MOD_BUILD)/generator.log 2>&1 \
	    || { cat $(GLS_MOD_BUILD)/generator.log; echo "FAIL gls-mod: no vectors"; exit 1; }

$(GLS_MOD_CHECKS): GLS_TIMEOUT = $(GLS_MOD_TIMEOUT)

gls-mod-synth gls-mod-routed: gls-mod-%: $(GLS_MOD_BUILD)/%/tb_mod.vvp $(GLS_MOD_VECTORS)
	$(call GLS_RUN,gls_mod_$*,sh -c 'cat $(GLS_MOD_BUILD)/generator.log && \
	    $(VVP) -n $< +vectors=$(GLS_MOD_VECTORS)')
	@grep -h '^FIGURE' $(RESULTS)/gls_mod_$*.log

gls-mod-xprop-synth gls-mod-xprop-routed: gls-mod-xprop-%: $(GLS_MOD_BUILD)/%/tb_gls_mod_xprop.vvp
	$(call GLS_RUN,gls_mod_xprop_$*,$(VVP) -n $<)
	@grep -h '^FIGURE' $(RESULTS)/gls_mod_xprop_$*.log

gls-mod:
	@$(MAKE) --no-print-directory -k -f $(ROOT)/Makefile BUILD=$(BUILD) $(GLS_MOD_CHECKS) \
	    && echo "PASS gls-mod: $(GLS_MOD_CHECKS)" \
	    || { echo "FAIL gls-mod: see the FAIL lines above"; exit 1; }
