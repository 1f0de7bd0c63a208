# Loop tests: the carrier, timing and AGC loops driven through usher_demod in tb_top, with
# a probe bound into usher_demod that traces every strobe at the context write ports.
# Verilator only: the runs are 2.4 to 45.5 million cycles each, minutes in Verilator and far
# beyond the test time budget in Icarus, which also has no bind for the probe.

LOOP_BUILD := $(BUILD)/loop
LOOP_TB_SOURCES := $(addprefix $(ROOT)/tests/top/,tb_top.sv tb_smp_mux_bfm.sv tb_cfg_bfm.sv \
	tb_frm_sink.sv tb_sts_sink.sv tb_protocol_monitor.sv tb_scoreboard.sv)
LOOP_CHECKERS := $(sort $(wildcard $(ROOT)/tests/checkers/*.sv))
LOOP_PROBE := $(ROOT)/tests/loop/usher_loop_probe.sv $(ROOT)/tests/loop/usher_loop_probe_bind.sv
LOOP_MODEL := $(addprefix $(ROOT)/tests/model/,usher_model.py usher_stim.py usher_tx.py) \
	$(ROOT)/tests/loop/loop_stim.py
LOOP_VERILATOR := $(LOOP_BUILD)/obj/Vtb_top
LOOP_NAMES := acquisition stability inverted fullscale level_sweep agc_steps

$(LOOP_VERILATOR): $(LOOP_TB_SOURCES) $(LOOP_CHECKERS) $(LOOP_PROBE) $(RTL_SOURCES) $(wildcard $(RTL_INCDIR)/*.vh)
	@mkdir -p $(LOOP_BUILD)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) --timescale 1ns/1ps +incdir+$(RTL_INCDIR) \
		$(RTL_SOURCES) $(LOOP_TB_SOURCES) $(LOOP_CHECKERS) $(LOOP_PROBE) --top-module tb_top \
		-Mdir $(LOOP_BUILD)/obj

# Stimulus, model frames and run arguments of tests/cases/loop_<name>.json.
$(LOOP_BUILD)/%/run_args.txt: $(ROOT)/tests/cases/loop_%.json $(LOOP_MODEL)
	@mkdir -p $(LOOP_BUILD)/$*
	$(PYTHON) $(ROOT)/tests/loop/loop_stim.py $< $(LOOP_BUILD)/$*

.PRECIOUS: $(LOOP_BUILD)/%/run_args.txt

# Run the testbench (its log kept for the analysis), then the analysis, which prints the
# figures and the final PASS or FAIL; a testbench failure is a test failure. loop_agc_steps
# needs 1,300 ms of a 1 kbit/s link, 45.5 million cycles (5 to 15 minutes in Verilator,
# depending on the load), so its time limit is longer than the default.
LOOP_TIMEOUT_agc_steps := 2700

define LOOP_TEST
TESTS += loop_$(1)
$$(RESULTS)/loop_$(1).status: $$(LOOP_VERILATOR) $$(LOOP_BUILD)/$(1)/run_args.txt $$(ROOT)/tests/loop/loop_check.py
	@TEST_TIMEOUT=$$(or $$(LOOP_TIMEOUT_$(1)),$$(TEST_TIMEOUT)) \
	$$(RUN_TEST) loop_$(1) sh -c '$$(LOOP_VERILATOR) $$$$(cat $$(LOOP_BUILD)/$(1)/run_args.txt) \
		> $$(LOOP_BUILD)/$(1)/tb.log 2>&1; status=$$$$?; cat $$(LOOP_BUILD)/$(1)/tb.log; \
		$$(PYTHON) $$(ROOT)/tests/loop/loop_check.py $(1) $$(LOOP_BUILD)/$(1) || exit 1; exit $$$$status'
endef

$(foreach name,$(LOOP_NAMES),$(eval $(call LOOP_TEST,$(name))))

# Model loop checks: the receiver model alone on the study script's NumPy link, many noise
# seeds (tests/model/loop_study.py): 1 kbit/s acquisition at +-200 Hz over 20 seeds, AGC
# steps per 1,000 bits at 1, 8 and 64 kbit/s, BER at 64 kbit/s against theory; and the
# false-alignment rule of frame sync on the lines of use case 1 and the BER use case (made
# from their scenarios, so the check also depends on those and on the transmitter) and on
# links with the sync word copied into the payload; the recovery after a true LOCK that the
# rule ends on a poor line, when the payload carries the sync word at a fixed place; and LOCK
# within 256 bit periods plus three frames on framed links whose timing starts where it pulls
# in slowest: 800 at 1 kbit/s, 0.5 to 0.6 bit from the bit edge, and 4,000 at 64 kbit/s,
# within 0.05 bit of half a bit, the early-late detector's null (frames from the
# transmitter's formatter).
MODEL_LOOP_NAMES := acquisition_1k agc_steps ber false_lock copy_true_lock lock_1k lock_64k
MODEL_LOOP_SOURCES := $(addprefix $(ROOT)/tests/model/,usher_model.py loop_study.py)
MODEL_LOOP_INPUTS_false_lock := $(addprefix $(ROOT)/tests/model/,usher_tx.py usher_stim.py) \
	$(addprefix $(ROOT)/tests/cases/,top_acceptance.json usecase_ber_64k.json)
MODEL_LOOP_INPUTS_copy_true_lock := $(ROOT)/tests/model/usher_tx.py
MODEL_LOOP_INPUTS_lock_1k := $(ROOT)/tests/model/usher_tx.py
MODEL_LOOP_INPUTS_lock_64k := $(ROOT)/tests/model/usher_tx.py

define MODEL_LOOP_TEST
TESTS += model_loop_$(1)
$$(RESULTS)/model_loop_$(1).status: $$(MODEL_LOOP_SOURCES) $$(MODEL_LOOP_INPUTS_$(1))
	@mkdir -p $$(LOOP_BUILD)
	@$$(RUN_TEST) model_loop_$(1) $$(PYTHON) $$(ROOT)/tests/model/loop_study.py $(1) --jobs 2 \
		--report $$(LOOP_BUILD)/model_loop_$(1).txt
endef

$(foreach name,$(MODEL_LOOP_NAMES),$(eval $(call MODEL_LOOP_TEST,$(name))))
