# make coverage: Verilator line and branch coverage of rtl/ and the test plan's cover points
# from the runs of COVERAGE_TESTS, rebuilt with coverage into their own build folder by the
# other fragments' rules. Fails below COVERAGE_MIN percent of lines or branches, on a failing
# run or on a cover point never hit; exclusions in tests/coverage/exclusions.vlt. The cover
# checkers carry no timescale, so its mismatch warning is off in these builds. Not in TESTS.

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DIR := $(ROOT)/tests/coverage
COVERAGE_MIN := 90
COVERAGE_CHECKERS := $(addprefix $(COVERAGE_DIR)/,usher_cover_demod.sv usher_cover_frame_sync.sv \
    usher_cover_issue.sv usher_cover_cfg_store.sv usher_cover_timing_lock.sv usher_bind_cover.sv)
COVERAGE_FLAGS := -Wno-TIMESCALEMOD --coverage-line --coverage-user $(COVERAGE_DIR)/exclusions.vlt $(COVERAGE_CHECKERS)

# Runs of Verilator binaries only (the runner adds the coverage file plusarg). One run per
# unit bench at its default parameters, the mixer at SMP_W = 8 (a width that reaches
# its limit), the CHANNELS = 1 builds of the control units and the top level (the generate
# branches of one channel), and the frame-sync bench at SYNC_ERRS 0, MISS_LIMIT 1, MAXLEN 1;
# the other parameter variants of make test add no line or branch and are left out to keep
# the builds few.
COVERAGE_TESTS := top_smoke top_reset top_sync_in_payload top_one_channel \
    unit_issue unit_issue_ch1 unit_ctrl_bind unit_cfg_store unit_cfg_store_ch1 \
    unit_cfg_store_accepted_bad unit_ctx_rf \
    unit_dco unit_mixer unit_mixer_smp8 unit_bit_nco unit_integrator unit_agc unit_fll unit_carrier_lock \
    unit_costas_loop unit_bit_sync unit_timing_lock \
    unit_frame_sync unit_frame_sync_p0 unit_fletcher unit_frame_out unit_frame_out_small \
    unit_frame_queue unit_fifo unit_status unit_ram_1p unit_clock_gate

.PHONY: coverage
coverage:
	@rm -f $(COVERAGE_BUILD)/results/*.dat
	@$(MAKE) --no-print-directory -f $(ROOT)/Makefile BUILD=$(COVERAGE_BUILD) \
	    VERILATOR_TB_FLAGS="$(VERILATOR_TB_FLAGS) $(COVERAGE_FLAGS)" \
	    RUN_TEST=$(COVERAGE_DIR)/run_covered.sh test TESTS="$(COVERAGE_TESTS)" \
	    || { echo "FAIL coverage: a coverage run failed (see the summary above)"; exit 1; }
	@$(PYTHON) $(COVERAGE_DIR)/coverage_report.py $(COVERAGE_MIN) $(COVERAGE_DIR)/cover_points.txt \
	    $(addprefix $(COVERAGE_BUILD)/results/,$(addsuffix .dat,$(COVERAGE_TESTS))) \
	    | tee $(COVERAGE_BUILD)/report.txt; exit $${PIPESTATUS[0]}
