# Loopback self-test: usher_mod instances feeding one usher_demod (tests/loopback/tb_loopback.sv),
# one Verilator build with the bound checkers of usher_demod, two scenarios: without noise and
# with Gaussian noise at 12 dB. The usher_mod checker runs in the mod_top tests; bound into
# eight instances here it would add a third to a run of some 40 million cycles. The set-up (settings, start cycles, s_dat words and the
# frames the modulators send, from the usher_mod model) is generated into the build folder.
# Not run in Icarus: a scenario is 40 to 80 million cycles.

LOOPBACK_BUILD := $(BUILD)/loopback
LOOPBACK_DIR := $(ROOT)/tests/loopback
LOOPBACK_TB := $(LOOPBACK_DIR)/tb_loopback.sv $(LOOPBACK_DIR)/tb_lb_channel.sv
LOOPBACK_RTL := $(sort $(RTL_SOURCES) $(addprefix $(ROOT)/,$(shell sed -e 's://.*::' \
    -e '/^[[:space:]]*+/d' $(ROOT)/rtl/usher_mod.f)))
LOOPBACK_CHECKERS := $(filter-out %/usher_mod_checker.sv %/usher_bind_mod.sv, \
    $(sort $(wildcard $(ROOT)/tests/checkers/*.sv)))
LOOPBACK_GEN := $(LOOPBACK_DIR)/gen_loopback.py $(ROOT)/tests/mod/usher_mod_model.py \
    $(ROOT)/tests/model/usher_stim.py $(ROOT)/tests/cases/mod_seeds.txt
LOOPBACK_VERILATOR := $(LOOPBACK_BUILD)/obj/Vtb_loopback
LOOPBACK_INIT_SEED = $(shell awk '$$1 == "verilator-initial" { print $$2 }' $(ROOT)/tests/cases/mod_seeds.txt)

$(LOOPBACK_VERILATOR): $(LOOPBACK_TB) $(LOOPBACK_RTL) $(LOOPBACK_CHECKERS) $(wildcard $(RTL_INCDIR)/*.vh)
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) --timescale 1ns/1ps -I$(RTL_INCDIR) --top-module tb_loopback \
	    -Mdir $(@D) -o Vtb_loopback $(LOOPBACK_RTL) $(LOOPBACK_TB) $(LOOPBACK_CHECKERS) \
	    > $(LOOPBACK_BUILD)/build.log 2>&1 || { tail -30 $(LOOPBACK_BUILD)/build.log; exit 1; }

$(LOOPBACK_BUILD)/%/plusargs.txt: $(ROOT)/tests/cases/loopback_%.json $(LOOPBACK_GEN)
	@mkdir -p $(@D)
	@$(PYTHON) $(LOOPBACK_DIR)/gen_loopback.py $< $(@D) > $(@D)/generator.log 2>&1 \
	    || { cat $(@D)/generator.log; exit 1; }

.PRECIOUS: $(LOOPBACK_BUILD)/%/plusargs.txt

TESTS += loopback_clean loopback_noise

# A scenario takes 7 to 9 minutes of processor time; on a loaded machine the two runs took
# up to 1,214 s of wall clock, past the default per-test limit, so they have a limit of their
# own (a hang inside the simulation stops at its cycle watchdog long before).
LOOPBACK_TIMEOUT := 2400

$(RESULTS)/loopback_%.status: $(LOOPBACK_VERILATOR) $(LOOPBACK_BUILD)/%/plusargs.txt
	@TEST_TIMEOUT=$(LOOPBACK_TIMEOUT) $(RUN_TEST) loopback_$* sh -c 'cat $(LOOPBACK_BUILD)/$*/generator.log && \
	    $(LOOPBACK_VERILATOR) $$(cat $(LOOPBACK_BUILD)/$*/plusargs.txt) \
	    +verilator+rand+reset+2 +verilator+seed+$(LOOPBACK_INIT_SEED)'
