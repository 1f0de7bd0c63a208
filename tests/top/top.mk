# Top-level tests: one Verilator build of tb_top (with every bound checker of tests/checkers)
# shared by the CHANNELS = 8 scenarios, one build each at CHANNELS = 16 and 1, one Icarus build
# (no bind, no concurrent SVA), and the stimulus and expected frames and status records of
# each scenario generated into the build folder at test time.

TOP_BUILD := $(BUILD)/top
TOP_TB_SOURCES := $(addprefix $(ROOT)/tests/top/,tb_top.sv tb_smp_mux_bfm.sv tb_cfg_bfm.sv \
	tb_frm_sink.sv tb_sts_sink.sv tb_protocol_monitor.sv tb_scoreboard.sv)
TOP_CHANNEL_BUILDS := 16 1
TOP_CHECKERS := $(sort $(wildcard $(ROOT)/tests/checkers/*.sv))
TOP_MODEL := $(addprefix $(ROOT)/tests/model/,usher_model.py usher_stim.py usher_tx.py)
TOP_VERILATOR := $(TOP_BUILD)/obj/Vtb_top
TOP_ICARUS := $(TOP_BUILD)/icarus/tb_top.vvp
TOP_RANDOM_INIT = +verilator+rand+reset+2 +verilator+seed+$$(cat $(TOP_BUILD)/$(1)/init_seed.txt)

$(TOP_VERILATOR): $(TOP_TB_SOURCES) $(TOP_CHECKERS) $(RTL_SOURCES) $(wildcard $(RTL_INCDIR)/*.vh)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) --timescale 1ns/1ps +incdir+$(RTL_INCDIR) \
		$(RTL_SOURCES) $(TOP_TB_SOURCES) $(TOP_CHECKERS) --top-module tb_top \
		-Mdir $(TOP_BUILD)/obj

# The same testbench at the ends of the CHANNELS range: $(TOP_BUILD)/obj_<CHANNELS>/Vtb_top
$(foreach channels,$(TOP_CHANNEL_BUILDS),$(TOP_BUILD)/obj_$(channels)/Vtb_top): \
    $(TOP_BUILD)/obj_%/Vtb_top: $(TOP_TB_SOURCES) $(TOP_CHECKERS) $(RTL_SOURCES) $(wildcard $(RTL_INCDIR)/*.vh)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) --timescale 1ns/1ps +incdir+$(RTL_INCDIR) \
		$(RTL_SOURCES) $(TOP_TB_SOURCES) $(TOP_CHECKERS) --top-module tb_top -GCHANNELS=$* \
		-Mdir $(TOP_BUILD)/obj_$*

$(TOP_ICARUS): $(TOP_TB_SOURCES) $(RTL_SOURCES) $(wildcard $(RTL_INCDIR)/*.vh)
	@mkdir -p $(TOP_BUILD)/icarus
	$(IVERILOG) -I$(RTL_INCDIR) -s tb_top -o $@ $(RTL_SOURCES) $(TOP_TB_SOURCES)

# Stimulus, model frames and plusargs of tests/cases/top_<scenario>.json.
$(TOP_BUILD)/%/expected.txt: $(ROOT)/tests/cases/top_%.json $(TOP_MODEL)
	@mkdir -p $(TOP_BUILD)/$*
	$(PYTHON) $(ROOT)/tests/model/usher_stim.py stim $< $(TOP_BUILD)/$*
	$(PYTHON) $(ROOT)/tests/model/usher_stim.py expect $(TOP_BUILD)/$*

.PRECIOUS: $(TOP_BUILD)/%/expected.txt

# The scenarios run on the CHANNELS = 8 Verilator build, each with its own random initial
# state; the others (CHANNELS 16 and 1, Icarus) have rules of their own below.
TOP_SCENARIOS_8 := smoke acceptance reset sync_in_payload max_length slip_and_misses bit_slips \
	false_lock false_lock_clean timing_pullin_1k timing_pullin_64k

$(TOP_SCENARIOS_8:%=$(RESULTS)/top_%.status): $(RESULTS)/top_%.status: $(TOP_VERILATOR) \
    $(TOP_BUILD)/%/expected.txt
	@$(RUN_TEST) top_$* $(TOP_VERILATOR) $$(cat $(TOP_BUILD)/$*/plusargs.txt) \
		$(call TOP_RANDOM_INIT,$*)

# top_max_length: frames of MAXLEN words, eight channels at 32 and 64 kbit/s with N = 256.
TESTS += top_smoke top_smoke_icarus top_acceptance top_reset top_sync_in_payload top_full_rate \
	top_one_channel top_max_length

# Icarus: its own short scenario, as Icarus runs this design far more slowly than Verilator.
$(RESULTS)/top_smoke_icarus.status: $(TOP_ICARUS) $(TOP_BUILD)/smoke_icarus/expected.txt
	@$(RUN_TEST) top_smoke_icarus $(VVP) -n $(TOP_ICARUS) $$(cat $(TOP_BUILD)/smoke_icarus/plusargs.txt)

# Cycle slips (180 degree carrier steps after LOCK), sync-word errors, flywheel frames and
# MISS_LIMIT: eight channels at 32 and 64 kbit/s.
TESTS += top_slip_and_misses

# Timing slips (a line bit lost or sent twice) after LOCK in data, sync and checksum words,
# two-bit slips and a slip undone one frame later: eight channels at 32 and 64 kbit/s.
TESTS += top_bit_slips

# CHANNELS = 16: sixteen channels fill the block, one sample in every clock cycle.
$(RESULTS)/top_full_rate.status: $(TOP_BUILD)/obj_16/Vtb_top $(TOP_BUILD)/full_rate/expected.txt
	@$(RUN_TEST) top_full_rate $(TOP_BUILD)/obj_16/Vtb_top $$(cat $(TOP_BUILD)/full_rate/plusargs.txt) \
		$(call TOP_RANDOM_INIT,full_rate)

# CHANNELS = 1: one channel in bursts of back-to-back samples.
$(RESULTS)/top_one_channel.status: $(TOP_BUILD)/obj_1/Vtb_top $(TOP_BUILD)/one_channel/expected.txt
	@$(RUN_TEST) top_one_channel $(TOP_BUILD)/obj_1/Vtb_top $$(cat $(TOP_BUILD)/one_channel/plusargs.txt) \
		$(call TOP_RANDOM_INIT,one_channel)

# CHANNELS = 16 at full rate with cfg writes in operation: s_smp_ready and s_cfg_ready checked
# against the issue stage's rules through every write.
TESTS += top_cfg_full_rate
$(RESULTS)/top_cfg_full_rate.status: $(TOP_BUILD)/obj_16/Vtb_top $(TOP_BUILD)/cfg_full_rate/expected.txt
	@$(RUN_TEST) top_cfg_full_rate $(TOP_BUILD)/obj_16/Vtb_top $$(cat $(TOP_BUILD)/cfg_full_rate/plusargs.txt) \
		$(call TOP_RANDOM_INIT,cfg_full_rate)

# False alignment: the sync word copied at a fixed place in every payload; a false LOCK on the
# copy must end and the channel lock on the true boundary within the specification's recovery
# bound, after sync-word errors (top_false_lock) and on a clean line (top_false_lock_clean).
TESTS += top_false_lock top_false_lock_clean

# LOCK time at 1 kbit/s where the timing loop pulls in longest: seven channels whose line
# timing starts 0.5 to 0.6 bit from the bit edge, each held to 256 bit periods plus three frames.
TESTS += top_timing_pullin_1k

# LOCK time at 64 kbit/s from a line timing near half a bit, where the early-late detector's
# null holds the narrow timing row: eight channels, each held to 256 bit periods plus three frames.
TESTS += top_timing_pullin_64k
