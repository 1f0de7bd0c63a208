# Unit tests of the control path (usher_issue, usher_cfg_store, usher_ctx_rf) and the
# block-level run of the bound control checkers. Verilator builds bind the checkers of
# tests/checkers; Icarus builds have no bind and run the testbenches alone.

CTRL_BUILD := $(BUILD)/unit_ctrl
CTRL_SEEDS := $(ROOT)/tests/cases/ctrl_seeds.txt
CTRL_CHECKERS := $(ROOT)/tests/checkers/usher_issue_checker.sv \
	$(ROOT)/tests/checkers/usher_cfg_store_checker.sv \
	$(ROOT)/tests/checkers/usher_pipeline_checker.sv \
	$(ROOT)/tests/checkers/usher_bind_ctrl.sv

# Seed by name from the seeds file; an unknown name gives no +seed and the test fails
ctrl_seed = $(shell awk '$$1 == "$(1)" { print $$2 }' $(CTRL_SEEDS))

# ctrl_verilator_rule NAME DIR TOP TB_SOURCE RTL_FILES PARAMETERS
define ctrl_verilator_rule
$(CTRL_BUILD)/$(2)/V$(3): $(4) $(5) $(CTRL_CHECKERS) $(wildcard $(RTL_INCDIR)/*.vh) $(CTRL_SEEDS) \
		$(UNIT_COMMON_INCLUDES)
	@mkdir -p $(CTRL_BUILD)/$(2)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) --timescale 1ns/1ps --top-module $(3) $(6) -I$(RTL_INCDIR) -I$(UNIT_COMMON_DIR) \
		-Mdir $(CTRL_BUILD)/$(2) -o V$(3) $(5) $(CTRL_CHECKERS) $(4) > $(CTRL_BUILD)/$(2)/build.log 2>&1 \
		|| { tail -30 $(CTRL_BUILD)/$(2)/build.log; exit 1; }
endef

# ctrl_icarus_rule NAME DIR TOP TB_SOURCE RTL_FILES PARAMETERS
define ctrl_icarus_rule
$(CTRL_BUILD)/$(2)/$(3).vvp: $(4) $(5) $(wildcard $(RTL_INCDIR)/*.vh) $(CTRL_SEEDS) $(UNIT_COMMON_INCLUDES)
	@mkdir -p $(CTRL_BUILD)/$(2)
	$(IVERILOG) -s $(3) $(6) -I $(RTL_INCDIR) -I $(UNIT_COMMON_DIR) -o $$@ $(5) $(4)
endef

CTRL_ISSUE_TB := $(ROOT)/tests/unit/issue/tb_issue.sv $(UNIT_COMMON_SOURCES)
CTRL_ISSUE_RTL := $(RTL_SOURCES)
CTRL_CFG_TB := $(ROOT)/tests/unit/cfg_store/tb_cfg_store.sv $(UNIT_COMMON_SOURCES)
CTRL_CFG_RTL := $(RTL_SOURCES)
CTRL_RF_TB := $(ROOT)/tests/unit/ctx_rf/tb_ctx_rf_lane.sv $(ROOT)/tests/unit/ctx_rf/tb_ctx_rf.sv \
	$(UNIT_COMMON_SOURCES)
CTRL_RF_RTL := $(RTL_SOURCES)
CTRL_BIND_TB := $(ROOT)/tests/unit/issue/tb_ctrl_bind.sv $(UNIT_COMMON_SOURCES)

# usher_issue at CHANNELS = 8 (default), 1 and 16
$(eval $(call ctrl_verilator_rule,unit_issue,issue,tb_issue,$(CTRL_ISSUE_TB),$(CTRL_ISSUE_RTL),-GCHANNELS=8))
$(eval $(call ctrl_verilator_rule,unit_issue_ch1,issue_ch1,tb_issue,$(CTRL_ISSUE_TB),$(CTRL_ISSUE_RTL),-GCHANNELS=1))
$(eval $(call ctrl_verilator_rule,unit_issue_ch16,issue_ch16,tb_issue,$(CTRL_ISSUE_TB),$(CTRL_ISSUE_RTL),-GCHANNELS=16))
$(eval $(call ctrl_icarus_rule,unit_issue_icarus,issue,tb_issue,$(CTRL_ISSUE_TB),$(CTRL_ISSUE_RTL),-Ptb_issue.CHANNELS=8))
$(eval $(call ctrl_icarus_rule,unit_issue_ch1_icarus,issue_ch1,tb_issue,$(CTRL_ISSUE_TB),$(CTRL_ISSUE_RTL),-Ptb_issue.CHANNELS=1))
$(eval $(call ctrl_icarus_rule,unit_issue_ch16_icarus,issue_ch16,tb_issue,$(CTRL_ISSUE_TB),$(CTRL_ISSUE_RTL),-Ptb_issue.CHANNELS=16))

TESTS += unit_issue unit_issue_ch1 unit_issue_ch16
TESTS += unit_issue_icarus unit_issue_ch1_icarus unit_issue_ch16_icarus
# Reset value of s_smp_ready: high in the first cycle after reset (Issue stage)
TESTS += unit_issue_reset_ready

$(RESULTS)/unit_issue.status: $(CTRL_BUILD)/issue/Vtb_issue
	@$(RUN_TEST) unit_issue $< +seed=$(call ctrl_seed,issue) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,issue-initial)
$(RESULTS)/unit_issue_ch1.status: $(CTRL_BUILD)/issue_ch1/Vtb_issue
	@$(RUN_TEST) unit_issue_ch1 $< +seed=$(call ctrl_seed,issue) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,issue-initial)
$(RESULTS)/unit_issue_ch16.status: $(CTRL_BUILD)/issue_ch16/Vtb_issue
	@$(RUN_TEST) unit_issue_ch16 $< +seed=$(call ctrl_seed,issue) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,issue-initial)
$(RESULTS)/unit_issue_reset_ready.status: $(CTRL_BUILD)/issue/Vtb_issue
	@$(RUN_TEST) unit_issue_reset_ready $< +case=reset_ready +seed=$(call ctrl_seed,issue) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,issue-initial)
$(RESULTS)/unit_issue_icarus.status: $(CTRL_BUILD)/issue/tb_issue.vvp
	@$(RUN_TEST) unit_issue_icarus $(VVP) -n $< +seed=$(call ctrl_seed,issue)
$(RESULTS)/unit_issue_ch1_icarus.status: $(CTRL_BUILD)/issue_ch1/tb_issue.vvp
	@$(RUN_TEST) unit_issue_ch1_icarus $(VVP) -n $< +seed=$(call ctrl_seed,issue)
$(RESULTS)/unit_issue_ch16_icarus.status: $(CTRL_BUILD)/issue_ch16/tb_issue.vvp
	@$(RUN_TEST) unit_issue_ch16_icarus $(VVP) -n $< +seed=$(call ctrl_seed,issue)

# usher_issue with usher_cfg_store under a steady 16-slot multiplexer, cfg writes at every
# offset against one channel's slot (Issue stage, rule 1): CHANNELS = 16 and 8
CTRL_CFG_RATE_TB := $(ROOT)/tests/unit/issue/tb_issue_cfg_rate.sv \
	$(ROOT)/tests/checkers/usher_issue_model.sv $(UNIT_COMMON_SOURCES)
$(eval $(call ctrl_verilator_rule,unit_issue_cfg_rate,issue_cfg_rate,tb_issue_cfg_rate,$(CTRL_CFG_RATE_TB),$(RTL_SOURCES),-GCHANNELS=16))
$(eval $(call ctrl_verilator_rule,unit_issue_cfg_rate_ch8,issue_cfg_rate_ch8,tb_issue_cfg_rate,$(CTRL_CFG_RATE_TB),$(RTL_SOURCES),-GCHANNELS=8))
$(eval $(call ctrl_icarus_rule,unit_issue_cfg_rate_icarus,issue_cfg_rate,tb_issue_cfg_rate,$(CTRL_CFG_RATE_TB),$(RTL_SOURCES),-Ptb_issue_cfg_rate.CHANNELS=16))
$(eval $(call ctrl_icarus_rule,unit_issue_cfg_rate_ch8_icarus,issue_cfg_rate_ch8,tb_issue_cfg_rate,$(CTRL_CFG_RATE_TB),$(RTL_SOURCES),-Ptb_issue_cfg_rate.CHANNELS=8))

TESTS += unit_issue_cfg_rate unit_issue_cfg_rate_ch8
TESTS += unit_issue_cfg_rate_icarus unit_issue_cfg_rate_ch8_icarus

$(RESULTS)/unit_issue_cfg_rate.status: $(CTRL_BUILD)/issue_cfg_rate/Vtb_issue_cfg_rate
	@$(RUN_TEST) unit_issue_cfg_rate $< +seed=$(call ctrl_seed,issue-cfg-rate) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,issue-cfg-rate-initial)
$(RESULTS)/unit_issue_cfg_rate_ch8.status: $(CTRL_BUILD)/issue_cfg_rate_ch8/Vtb_issue_cfg_rate
	@$(RUN_TEST) unit_issue_cfg_rate_ch8 $< +seed=$(call ctrl_seed,issue-cfg-rate) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,issue-cfg-rate-initial)
$(RESULTS)/unit_issue_cfg_rate_icarus.status: $(CTRL_BUILD)/issue_cfg_rate/tb_issue_cfg_rate.vvp
	@$(RUN_TEST) unit_issue_cfg_rate_icarus $(VVP) -n $< +seed=$(call ctrl_seed,issue-cfg-rate)
$(RESULTS)/unit_issue_cfg_rate_ch8_icarus.status: $(CTRL_BUILD)/issue_cfg_rate_ch8/tb_issue_cfg_rate.vvp
	@$(RUN_TEST) unit_issue_cfg_rate_ch8_icarus $(VVP) -n $< +seed=$(call ctrl_seed,issue-cfg-rate)

# usher_cfg_store: (CHANNELS, PHASE_W, MAXLEN) = (8, 24, 256), (1, 20, 1), (16, 28, 1024)
CTRL_CFG_P8 := -GCHANNELS=8 -GPHASE_W=24 -GMAXLEN=256
CTRL_CFG_P1 := -GCHANNELS=1 -GPHASE_W=20 -GMAXLEN=1
CTRL_CFG_P16 := -GCHANNELS=16 -GPHASE_W=28 -GMAXLEN=1024
$(eval $(call ctrl_verilator_rule,unit_cfg_store,cfg_store,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(CTRL_CFG_P8)))
$(eval $(call ctrl_verilator_rule,unit_cfg_store_ch1,cfg_store_ch1,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(CTRL_CFG_P1)))
$(eval $(call ctrl_verilator_rule,unit_cfg_store_ch16,cfg_store_ch16,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(CTRL_CFG_P16)))
$(eval $(call ctrl_icarus_rule,unit_cfg_store_icarus,cfg_store,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(subst -G,-Ptb_cfg_store.,$(CTRL_CFG_P8))))
$(eval $(call ctrl_icarus_rule,unit_cfg_store_ch1_icarus,cfg_store_ch1,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(subst -G,-Ptb_cfg_store.,$(CTRL_CFG_P1))))
$(eval $(call ctrl_icarus_rule,unit_cfg_store_ch16_icarus,cfg_store_ch16,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(subst -G,-Ptb_cfg_store.,$(CTRL_CFG_P16))))

TESTS += unit_cfg_store unit_cfg_store_ch1 unit_cfg_store_ch16
TESTS += unit_cfg_store_icarus unit_cfg_store_ch1_icarus unit_cfg_store_ch16_icarus

# usher_cfg_store at both ends of the SYNC_ERRS range (sync-word check), default otherwise
CTRL_CFG_S0 := $(CTRL_CFG_P8) -GSYNC_ERRS=0
CTRL_CFG_S7 := $(CTRL_CFG_P8) -GSYNC_ERRS=7
$(eval $(call ctrl_verilator_rule,unit_cfg_store_sync0,cfg_store_sync0,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(CTRL_CFG_S0)))
$(eval $(call ctrl_verilator_rule,unit_cfg_store_sync7,cfg_store_sync7,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(CTRL_CFG_S7)))
$(eval $(call ctrl_icarus_rule,unit_cfg_store_sync7_icarus,cfg_store_sync7,tb_cfg_store,$(CTRL_CFG_TB),$(CTRL_CFG_RTL),$(subst -G,-Ptb_cfg_store.,$(CTRL_CFG_S7))))

TESTS += unit_cfg_store_sync0 unit_cfg_store_sync7 unit_cfg_store_sync7_icarus

$(RESULTS)/unit_cfg_store_sync0.status: $(CTRL_BUILD)/cfg_store_sync0/Vtb_cfg_store
	@$(RUN_TEST) unit_cfg_store_sync0 $< +seed=$(call ctrl_seed,cfg-store) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,cfg-store-initial)
$(RESULTS)/unit_cfg_store_sync7.status: $(CTRL_BUILD)/cfg_store_sync7/Vtb_cfg_store
	@$(RUN_TEST) unit_cfg_store_sync7 $< +seed=$(call ctrl_seed,cfg-store) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,cfg-store-initial)
$(RESULTS)/unit_cfg_store_sync7_icarus.status: $(CTRL_BUILD)/cfg_store_sync7/tb_cfg_store.vvp
	@$(RUN_TEST) unit_cfg_store_sync7_icarus $(VVP) -n $< +seed=$(call ctrl_seed,cfg-store)
# Reset value of s_cfg_ready: high in the first cycle after reset (Configuration)
TESTS += unit_cfg_store_reset_ready
# cfg_accepted at the handshake of a dropped write of a bad channel (Unit interfaces)
TESTS += unit_cfg_store_accepted_bad

$(RESULTS)/unit_cfg_store.status: $(CTRL_BUILD)/cfg_store/Vtb_cfg_store
	@$(RUN_TEST) unit_cfg_store $< +seed=$(call ctrl_seed,cfg-store) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,cfg-store-initial)
$(RESULTS)/unit_cfg_store_ch1.status: $(CTRL_BUILD)/cfg_store_ch1/Vtb_cfg_store
	@$(RUN_TEST) unit_cfg_store_ch1 $< +seed=$(call ctrl_seed,cfg-store) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,cfg-store-initial)
$(RESULTS)/unit_cfg_store_ch16.status: $(CTRL_BUILD)/cfg_store_ch16/Vtb_cfg_store
	@$(RUN_TEST) unit_cfg_store_ch16 $< +seed=$(call ctrl_seed,cfg-store) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,cfg-store-initial)
$(RESULTS)/unit_cfg_store_reset_ready.status: $(CTRL_BUILD)/cfg_store/Vtb_cfg_store
	@$(RUN_TEST) unit_cfg_store_reset_ready $< +case=reset_ready +seed=$(call ctrl_seed,cfg-store) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,cfg-store-initial)
$(RESULTS)/unit_cfg_store_accepted_bad.status: $(CTRL_BUILD)/cfg_store/Vtb_cfg_store
	@$(RUN_TEST) unit_cfg_store_accepted_bad $< +case=accepted_bad +seed=$(call ctrl_seed,cfg-store) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,cfg-store-initial)
$(RESULTS)/unit_cfg_store_icarus.status: $(CTRL_BUILD)/cfg_store/tb_cfg_store.vvp
	@$(RUN_TEST) unit_cfg_store_icarus $(VVP) -n $< +seed=$(call ctrl_seed,cfg-store)
$(RESULTS)/unit_cfg_store_ch1_icarus.status: $(CTRL_BUILD)/cfg_store_ch1/tb_cfg_store.vvp
	@$(RUN_TEST) unit_cfg_store_ch1_icarus $(VVP) -n $< +seed=$(call ctrl_seed,cfg-store)
$(RESULTS)/unit_cfg_store_ch16_icarus.status: $(CTRL_BUILD)/cfg_store_ch16/tb_cfg_store.vvp
	@$(RUN_TEST) unit_cfg_store_ch16_icarus $(VVP) -n $< +seed=$(call ctrl_seed,cfg-store)

# usher_ctx_rf: one testbench with instances of 1, 8 and 16 entries at several widths
$(eval $(call ctrl_verilator_rule,unit_ctx_rf,ctx_rf,tb_ctx_rf,$(CTRL_RF_TB),$(CTRL_RF_RTL),))
$(eval $(call ctrl_icarus_rule,unit_ctx_rf_icarus,ctx_rf,tb_ctx_rf,$(CTRL_RF_TB),$(CTRL_RF_RTL),))

TESTS += unit_ctx_rf unit_ctx_rf_icarus

$(RESULTS)/unit_ctx_rf.status: $(CTRL_BUILD)/ctx_rf/Vtb_ctx_rf
	@$(RUN_TEST) unit_ctx_rf $< +seed=$(call ctrl_seed,ctx-rf) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,ctx-rf-initial)
$(RESULTS)/unit_ctx_rf_icarus.status: $(CTRL_BUILD)/ctx_rf/tb_ctx_rf.vvp
	@$(RUN_TEST) unit_ctx_rf_icarus $(VVP) -n $< +seed=$(call ctrl_seed,ctx-rf)

# Block-level run of the bound control checkers (Verilator only: Icarus has no bind)
$(eval $(call ctrl_verilator_rule,unit_ctrl_bind,ctrl_bind,tb_ctrl_bind,$(CTRL_BIND_TB),$(RTL_SOURCES),-GCHANNELS=8))

TESTS += unit_ctrl_bind

$(RESULTS)/unit_ctrl_bind.status: $(CTRL_BUILD)/ctrl_bind/Vtb_ctrl_bind
	@$(RUN_TEST) unit_ctrl_bind $< +seed=$(call ctrl_seed,ctrl-bind) +verilator+rand+reset+2 +verilator+seed+$(call ctrl_seed,ctrl-bind-initial)

# ---------------------------------------------------------------------------------------
# Deliberate test bugs (make ctrl-planted): each copies the sources into its own build
# folder, applies one edit to the copy (never to the product), builds the named harness
# with the checkers and passes only if the run fails with the named checker's message.
# Runs continue past the first assertion (error limit) so that every firing checker is
# logged. Not part of TESTS: each needs its own Verilator build.
# ---------------------------------------------------------------------------------------
CTRL_PLANTED_DIR := $(CTRL_BUILD)/planted
CTRL_TOP_TB := tests/top/tb_top.sv tests/top/tb_smp_mux_bfm.sv tests/top/tb_cfg_bfm.sv \
	tests/top/tb_frm_sink.sv tests/top/tb_sts_sink.sv tests/top/tb_protocol_monitor.sv tests/top/tb_scoreboard.sv
CTRL_OWN_CHECKERS := tests/checkers/usher_issue_checker.sv tests/checkers/usher_cfg_store_checker.sv \
	tests/checkers/usher_pipeline_checker.sv tests/checkers/usher_bind_ctrl.sv
CTRL_RTL_LIST := $(filter rtl/%.v,$(shell cat $(ROOT)/rtl/usher_demod.f))

# The unit benches' shared clock and includes, in the copied tree
CTRL_UNIT_COMMON := +incdir+tests/unit/common tests/unit/common/tb_clock.sv
CTRL_HARNESS_issue := --top-module tb_issue -GCHANNELS=8 tests/unit/issue/tb_issue.sv $(CTRL_UNIT_COMMON)
CTRL_HARNESS_cfg_store := --top-module tb_cfg_store -GCHANNELS=8 tests/unit/cfg_store/tb_cfg_store.sv \
	$(CTRL_UNIT_COMMON)
CTRL_HARNESS_bind := --top-module tb_ctrl_bind -GCHANNELS=8 tests/unit/issue/tb_ctrl_bind.sv $(CTRL_UNIT_COMMON)
CTRL_HARNESS_cfg_rate := --top-module tb_issue_cfg_rate -GCHANNELS=16 tests/unit/issue/tb_issue_cfg_rate.sv \
	tests/checkers/usher_issue_model.sv $(CTRL_UNIT_COMMON)
CTRL_HARNESS_top := --top-module tb_top $(CTRL_TOP_TB)
CTRL_RUN_issue := +seed=$(call ctrl_seed,issue)
CTRL_RUN_cfg_store := +seed=$(call ctrl_seed,cfg-store)
CTRL_RUN_bind := +seed=$(call ctrl_seed,ctrl-bind)
CTRL_RUN_cfg_rate := +seed=$(call ctrl_seed,issue-cfg-rate)
CTRL_RUN_top = $$$$(cat stim/plusargs.txt)
CTRL_PREPARE_top = $(PYTHON) tests/model/usher_stim.py stim tests/cases/top_smoke.json stim && \
	$(PYTHON) tests/model/usher_stim.py expect stim &&

ctrl_comma := ,

# ctrl_plant NAME HARNESS FILE EXPECTED_MESSAGE OLD_TEXT NEW_TEXT
define ctrl_plant
CTRL_PLANTED += $(1)
$(CTRL_PLANTED_DIR)/$(1).result:
	@rm -rf $(CTRL_PLANTED_DIR)/$(1) && mkdir -p $(CTRL_PLANTED_DIR)/$(1)/tests
	@cp -r $(ROOT)/rtl $(CTRL_PLANTED_DIR)/$(1)/rtl
	@cp -r $(ROOT)/tests/unit $(ROOT)/tests/top $(ROOT)/tests/checkers $(ROOT)/tests/model \
		$(ROOT)/tests/cases $(CTRL_PLANTED_DIR)/$(1)/tests/
	@cd $(CTRL_PLANTED_DIR)/$(1) && PLANT_FILE="$(3)" PLANT_OLD="$(5)" PLANT_NEW="$(6)" $(PYTHON) -c \
		"import os; p = os.environ['PLANT_FILE']; s = open(p).read(); o = os.environ['PLANT_OLD']; \
		assert s.count(o) == 1, 'planted text not found exactly once in ' + p; \
		open(p, 'w').write(s.replace(o, os.environ['PLANT_NEW']))"
	@cd $(CTRL_PLANTED_DIR)/$(1) && $(VERILATOR) $(VERILATOR_TB_FLAGS) --timescale 1ns/1ps +incdir+rtl \
		-Mdir obj -o Vharness $(CTRL_RTL_LIST) $(CTRL_OWN_CHECKERS) $(CTRL_HARNESS_$(2)) > build.log 2>&1 \
		|| { echo "PLANTED $(1): BUILD ERROR (not a kill)"; echo "BUILD_ERROR $(1)" > $$@; exit 0; }
	@cd $(CTRL_PLANTED_DIR)/$(1) && { $(CTRL_PREPARE_$(2)) timeout 300 obj/Vharness $(CTRL_RUN_$(2)) \
		+verilator+rand+reset+2 +verilator+seed+1 +verilator+error+limit+50 > run.log 2>&1; echo $$$$? > run.rc; }
	@cd $(CTRL_PLANTED_DIR)/$(1) && if [ "$$$$(cat run.rc)" != 0 ] && grep -q "$(4)" run.log; then \
		echo "PLANTED $(1): CAUGHT by '$(4)'"; echo "CAUGHT $(1)" > $$@; \
		else echo "PLANTED $(1): MISSED (exit $$$$(cat run.rc))"; echo "MISSED $(1)" > $$@; fi
endef

$(eval $(call ctrl_plant,issue_hazard_window,issue,rtl/usher_issue.v,usher_issue_checker: channel .* entered P1,stage_index < HAZARD_STAGES,stage_index < HAZARD_STAGES - 1))
$(eval $(call ctrl_plant,issue_disabled_issued,issue,rtl/usher_issue.v,usher_issue_checker: sample of disabled,wire head_issue = head_ruled && head_enabled && !head_hazard;,wire head_issue = head_ruled && !head_hazard;))
$(eval $(call ctrl_plant,issue_bad_channel_issued,issue,rtl/usher_issue.v,usher_issue_checker: sample of bad channel,assign issue_channel = stage_channel_reg[CHANNEL_W-1:0];,assign issue_channel = stage_channel_reg[CHANNEL_W-1:0] | 4'd8;))
$(eval $(call ctrl_plant,issue_ready_combinational,issue,rtl/usher_issue.v,usher_issue_checker: s_smp_ready changed between,assign s_smp_ready = s_smp_ready_reg;,assign s_smp_ready = s_smp_ready_reg || !s_smp_valid;))
$(eval $(call ctrl_plant,issue_restart_lost,issue,rtl/usher_issue.v,usher_issue_checker: issue_restart differs,wire issue_restart_next = head_issue ? head_restart : issue_restart_reg;,wire issue_restart_next = head_issue ? 1'b0 : issue_restart_reg;))
$(eval $(call ctrl_plant,issue_apply_in_flight,issue,rtl/usher_issue.v,usher_issue_checker: cfg apply allowed while,cfg_hold && (before_count_reg == BEFORE_NONE) && !hold_channel_in_flight;,cfg_hold && (before_count_reg == BEFORE_NONE);))
$(eval $(call ctrl_plant,tb_smp_source_ignores_ready,issue,tests/unit/issue/tb_issue.sv,usher_issue_checker: s_smp source,if (!s_smp_valid || smp_fired) begin,if (1'b1) begin))
$(eval $(call ctrl_plant,cfg_apply_not_allowed,cfg_store,rtl/usher_cfg_store.v,usher_cfg_store_checker: held cfg left,wire apply_now = hold_valid_reg && cfg_apply_allowed;,wire apply_now = hold_valid_reg;))
$(eval $(call ctrl_plant,cfg_restart_kept,cfg_store,rtl/usher_cfg_store.v,usher_cfg_store_checker: a restart flag survived,wire restart_next = channel_apply || (restart_reg && !channel_restart_taken);,wire restart_next = channel_apply || restart_reg;))
$(eval $(call ctrl_plant,cfg_enable_every_channel,cfg_store,rtl/usher_cfg_store.v,usher_cfg_store_checker: a channel enable changed,wire enable_next = channel_apply ? hold_enable_reg : enable_reg;,wire enable_next = apply_now ? hold_enable_reg : enable_reg;))
$(eval $(call ctrl_plant,cfg_ready_combinational,cfg_store,rtl/usher_cfg_store.v,usher_cfg_store_checker: s_cfg_ready,assign s_cfg_ready = s_cfg_ready_reg;,assign s_cfg_ready = s_cfg_ready_reg || !s_cfg_valid;))
$(eval $(call ctrl_plant,tb_cfg_source_ignores_ready,cfg_store,tests/unit/cfg_store/tb_cfg_store.sv,usher_cfg_store_checker: s_cfg source,if (!s_cfg_valid || cfg_fired) begin,if (1'b1) begin))
# The sync-word check (Configuration, sync-word check) at offset 1 only, at offsets 1 .. 7,
# without its same-polarity or its inverted limit, each limit off by one, and the inverted
# limit without the k line bits of the window (d_k < 31 - SYNC_ERRS at every k)
$(eval $(call ctrl_plant,cfg_sync_offset_one,cfg_store,rtl/usher_cfg_store.v,tb_cfg_store .*cfg_hold_enable differs from the checked enable,wire cfg_sync_word_ok = &sync_offset_ok;,wire cfg_sync_word_ok = sync_offset_ok[0];))
$(eval $(call ctrl_plant,cfg_sync_offsets_seven,cfg_store,rtl/usher_cfg_store.v,tb_cfg_store .*cfg_hold_enable differs from the checked enable,localparam SYNC_CHECK_OFFSETS = 8;,localparam SYNC_CHECK_OFFSETS = 7;))
$(eval $(call ctrl_plant,cfg_sync_no_same_limit,cfg_store,rtl/usher_cfg_store.v,tb_cfg_store .*cfg_hold_enable differs from the checked enable,(overlap_distance > DISTANCE_MIN_EXCLUDED) &&,1'b1 &&))
$(eval $(call ctrl_plant,cfg_sync_no_inverted_limit,cfg_store,rtl/usher_cfg_store.v,tb_cfg_store .*cfg_hold_enable differs from the checked enable,(overlap_distance < DISTANCE_LIMIT_EXCLUDED);,1'b1;))
$(eval $(call ctrl_plant,cfg_sync_same_off_by_one,cfg_store,rtl/usher_cfg_store.v,tb_cfg_store .*cfg_hold_enable differs from the checked enable,(overlap_distance > DISTANCE_MIN_EXCLUDED),(overlap_distance >= DISTANCE_MIN_EXCLUDED)))
$(eval $(call ctrl_plant,cfg_sync_inv_off_by_one,cfg_store,rtl/usher_cfg_store.v,tb_cfg_store .*cfg_hold_enable differs from the checked enable,SYNC_W - SYNC_ERRS - offset;,SYNC_W - SYNC_ERRS - offset + 1;))
$(eval $(call ctrl_plant,cfg_sync_inv_without_k,cfg_store,rtl/usher_cfg_store.v,tb_cfg_store .*cfg_hold_enable differs from the checked enable,SYNC_W - SYNC_ERRS - offset;,SYNC_W - SYNC_ERRS - 1;))
# The head behind a held write waits in the cycle the write applies (the Issue stage's rule 1
# lets it go on), and a head that goes on then keeps the old enable and restart flag
$(eval $(call ctrl_plant,issue_cfg_head_waits,cfg_rate,rtl/usher_issue.v,tb_issue_cfg_rate .*s_smp_ready low outside reset,wire head_waits_cfg = head_after_cfg && !cfg_apply_now;,wire head_waits_cfg = head_after_cfg;))
$(eval $(call ctrl_plant,issue_cfg_head_waits_unit,issue,rtl/usher_issue.v,tb_issue .*differs from the reference,wire head_waits_cfg = head_after_cfg && !cfg_apply_now;,wire head_waits_cfg = head_after_cfg;))
$(eval $(call ctrl_plant,issue_cfg_head_old_enable,cfg_rate,rtl/usher_issue.v,tb_issue_cfg_rate .*differs from the reference model,wire head_with_cfg = head_after_cfg && cfg_apply_now;,wire head_with_cfg = 1'b0;))
$(eval $(call ctrl_plant,demod_stage_channel,bind,rtl/usher_issue.v,usher_pipeline_checker: two samples,stage_channel_reg[(shift_stage_index-1)*CHANNEL_W+:CHANNEL_W];,stage_channel_reg[(shift_stage_index-1)*CHANNEL_W+:CHANNEL_W] ^ 4'd1;))
$(eval $(call ctrl_plant,demod_err_input_not_sticky,bind,rtl/usher_demod.v,usher_pipeline_checker: err_input fell,wire err_input_next = bad_channel || cfg_error || (err_input_reg && !err_clear);,wire err_input_next = bad_channel || cfg_error;))
$(eval $(call ctrl_plant,demod_err_overrun_no_cause,bind,rtl/usher_demod.v,usher_pipeline_checker: err_overrun rose,wire err_overrun_next = overrun || (err_overrun_reg && !err_clear);,wire err_overrun_next = overrun || bad_channel || (err_overrun_reg && !err_clear);))
$(eval $(call ctrl_plant,demod_lock_at_reset,bind,rtl/usher_demod.v,usher_pipeline_checker: .*lock,lock_reg            <= {CHANNELS{1'b0}};,lock_reg            <= {CHANNELS{1'b1}};))
$(eval $(call ctrl_plant,demod_c_write_without_valid,bind,rtl/usher_demod.v,usher_pipeline_checker: partition C written without,assign c_write_enable = p7_valid && (p7_strobe || p7_restart_reg);,assign c_write_enable = p7_strobe || p7_restart_reg;))
$(eval $(call ctrl_plant,demod_d_write_without_valid,bind,rtl/usher_demod.v,usher_pipeline_checker: partition D written without,wire d_write_enable = p8_valid && (p8_boundary_reg || p8_restart_reg);,wire d_write_enable = p8_boundary_reg || p8_restart_reg;))
$(eval $(call ctrl_plant,demod_c_gate_without_valid,bind,rtl/usher_demod.v,usher_pipeline_checker: P6 bank gate enabled without,wire p6_c_enable = p5_valid && (p5_strobe || p5_restart_reg);,wire p6_c_enable = p5_strobe || p5_restart_reg;))
$(eval $(call ctrl_plant,frm_payload_moves_in_stall,top,rtl/usher_frame_out.v,usher_pipeline_checker: m_frm valid dropped,assign m_frm_data = out_entry[PF_DATA_LSB+:WORD_W];,assign m_frm_data = out_entry[PF_DATA_LSB+:WORD_W] ^ {15'd0$(ctrl_comma) !m_frm_ready};))
$(eval $(call ctrl_plant,frm_first_on_last_word,top,rtl/usher_frame_out.v,usher_pipeline_checker: m_frm_first inside,assign m_frm_first = out_entry[PF_FIRST_BIT];,assign m_frm_first = out_entry[PF_FIRST_BIT] || out_entry[PF_LAST_BIT];))
$(eval $(call ctrl_plant,frm_sum_ok_on_first_word,top,rtl/usher_frame_out.v,usher_pipeline_checker: m_frm_sum_ok high,assign m_frm_sum_ok = out_entry[PF_SUM_OK_BIT];,assign m_frm_sum_ok = out_entry[PF_SUM_OK_BIT] || out_entry[PF_FIRST_BIT];))

# Every deliberate test bug must be caught; a missed one or a build error fails the target
ctrl-planted: $(addprefix $(CTRL_PLANTED_DIR)/,$(addsuffix .result,$(CTRL_PLANTED)))
	@cat $^ | sort
	@! grep -qv '^CAUGHT' $^

.PHONY: ctrl-planted $(addprefix $(CTRL_PLANTED_DIR)/,$(addsuffix .result,$(CTRL_PLANTED)))
