# make formal: SymbiYosys proofs (prove mode) of the key control properties, one run per
# harness and parameter set, and cover-mode runs that reach the false-lock exit, the
# retarded bit of the timing loop and the timing lock and unlock, in parallel; each prints a
# PASS or FAIL line. Anything but a finished proof (a failed property, an unreached cover, an
# undecided or crashed engine, the time limit) fails.
# Not part of TESTS. The harnesses and .sby files are in tests/formal/, the issue-stage
# reference model in tests/checkers/usher_issue_model.sv. The frame buffer and frame out
# are proved at one channel by PDR and at 2, 3 and 8 channels by k-induction.

FORMAL_BUILD := $(BUILD)/formal
FORMAL_DIR := $(ROOT)/tests/formal
SBY := sby
# Wall-clock limit of one proof in seconds; reaching it fails the proof
FORMAL_TIMEOUT ?= 900

# run name: .sby file and task (empty for a file without tasks)
FRAME_CHANNEL_TASKS := ch2_len2 ch2_len5 ch3_len5 ch8_len5
FORMAL_RUNS := frame_sync frame_sync_cover ctrl frame_buffer frame_out fifo_depth1 fifo_depth2 \
    fifo_depth3 fifo_depth4 \
    $(addprefix frame_buffer_,$(FRAME_CHANNEL_TASKS)) $(addprefix frame_out_,$(FRAME_CHANNEL_TASKS))
formal_sby_frame_sync := frame_sync.sby
formal_task_frame_sync := prove
# The false-lock exit reached from reset (cover mode: every cover statement must be reached)
formal_sby_frame_sync_cover := frame_sync.sby
formal_task_frame_sync_cover := cover
formal_sby_ctrl := ctrl.sby
formal_sby_frame_buffer := frame_buffer.sby
formal_sby_frame_out := frame_out.sby
formal_sby_fifo_depth1 := fifo.sby
formal_task_fifo_depth1 := depth1
formal_sby_fifo_depth2 := fifo.sby
formal_task_fifo_depth2 := depth2
formal_sby_fifo_depth3 := fifo.sby
formal_task_fifo_depth3 := depth3
formal_sby_fifo_depth4 := fifo.sby
formal_task_fifo_depth4 := depth4
formal_sby_frame_buffer_ch2_len2 := frame_buffer_channels.sby
formal_task_frame_buffer_ch2_len2 := ch2_len2
formal_sby_frame_buffer_ch2_len5 := frame_buffer_channels.sby
formal_task_frame_buffer_ch2_len5 := ch2_len5
formal_sby_frame_buffer_ch3_len5 := frame_buffer_channels.sby
formal_task_frame_buffer_ch3_len5 := ch3_len5
formal_sby_frame_buffer_ch8_len5 := frame_buffer_channels.sby
formal_task_frame_buffer_ch8_len5 := ch8_len5
formal_sby_frame_out_ch2_len2 := frame_out_channels.sby
formal_task_frame_out_ch2_len2 := ch2_len2
formal_sby_frame_out_ch2_len5 := frame_out_channels.sby
formal_task_frame_out_ch2_len5 := ch2_len5
formal_sby_frame_out_ch3_len5 := frame_out_channels.sby
formal_task_frame_out_ch3_len5 := ch3_len5
formal_sby_frame_out_ch8_len5 := frame_out_channels.sby
formal_task_frame_out_ch8_len5 := ch8_len5
# The sync-word check of usher_cfg_store over every 32-bit word, at SYNC_ERRS = 0, 2 and 7
SYNC_CHECK_TASKS := errs0 errs2 errs7
FORMAL_RUNS += $(addprefix sync_check_,$(SYNC_CHECK_TASKS))
formal_sby_sync_check_errs0 := sync_check.sby
formal_task_sync_check_errs0 := errs0
formal_sby_sync_check_errs2 := sync_check.sby
formal_task_sync_check_errs2 := errs2
formal_sby_sync_check_errs7 := sync_check.sby
formal_task_sync_check_errs7 := errs7
# One channel's bit-timing loop (usher_bit_nco, the gear of usher_timing_lock and the
# usher_bit_sync filter) at PHASE_W = 20, 24 and 28, and a cover-mode run from the restart
# state that reaches a retarded mid, the suppressed second crossing of the half turn and the
# boundary after it
BIT_TIMING_TASKS := pw20 pw24 pw28
FORMAL_RUNS += $(addprefix bit_timing_,$(BIT_TIMING_TASKS)) bit_timing_cover
formal_sby_bit_timing_pw20 := bit_timing.sby
formal_task_bit_timing_pw20 := pw20
formal_sby_bit_timing_pw24 := bit_timing.sby
formal_task_bit_timing_pw24 := pw24
formal_sby_bit_timing_pw28 := bit_timing.sby
formal_task_bit_timing_pw28 := pw28
formal_sby_bit_timing_cover := bit_timing.sby
formal_task_bit_timing_cover := cover
# usher_timing_lock with partition C's timing fields in harness registers (k-induction from
# any state), and a cover-mode run from the restart state that reaches the timing lock and
# the unlock after it
FORMAL_RUNS += timing_lock timing_lock_cover
formal_sby_timing_lock := timing_lock.sby
formal_task_timing_lock := prove
formal_sby_timing_lock_cover := timing_lock.sby
formal_task_timing_lock_cover := cover

FORMAL_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_RUNS)))
FORMAL_SOURCES := $(wildcard $(FORMAL_DIR)/*.sv $(FORMAL_DIR)/*.v $(FORMAL_DIR)/*.sby) \
    $(ROOT)/tests/checkers/usher_issue_model.sv $(RTL_SOURCES) $(wildcard $(RTL_INCDIR)/*.vh)

.PHONY: formal
formal:
	@rm -f $(FORMAL_RESULTS)
	@mkdir -p $(FORMAL_BUILD)
	@$(MAKE) --no-print-directory -k -j$(JOBS) -f $(ROOT)/Makefile $(FORMAL_RESULTS) || true
	@failed=0; for run in $(FORMAL_RUNS); do \
	    result=$(FORMAL_BUILD)/$$run.result; \
	    if [ -f $$result ]; then cat $$result; else echo "FAIL formal-$$run: no result"; fi; \
	    grep -q '^PASS' $$result 2> /dev/null || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -eq 0 ]; then echo "PASS formal: $(words $(FORMAL_RUNS)) runs"; \
	else echo "FAIL formal: $$failed of $(words $(FORMAL_RUNS)) runs did not pass"; exit 1; fi

# A run passes only on sby's own "DONE (PASS, rc=0)" with exit status 0; the failed
# properties of a failing run are listed from its log.
$(FORMAL_RESULTS): $(FORMAL_BUILD)/%.result: $(FORMAL_SOURCES)
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@start=$$(date +%s); cd $(FORMAL_DIR) && TMPDIR=/tmp timeout --kill-after=30 $(FORMAL_TIMEOUT) \
	    $(SBY) -f -d $(FORMAL_BUILD)/$* $(formal_sby_$*) $(formal_task_$*) > $(FORMAL_BUILD)/$*.log 2>&1; \
	    code=$$?; seconds=$$(($$(date +%s) - start)); \
	    if [ $$code -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_BUILD)/$*.log; then \
	      echo "PASS formal-$*: $(if $(filter cover,$(formal_task_$*)),every cover reached,proved)" \
	        "($(strip $(formal_sby_$*) $(formal_task_$*)), $$seconds s)" > $@; \
	    elif [ $$code -eq 124 ] || [ $$code -eq 137 ]; then \
	      echo "FAIL formal-$*: time-out after $(FORMAL_TIMEOUT) s" > $@; \
	    else \
	      echo "FAIL formal-$*: $$(grep -o 'DONE (.*)' $(FORMAL_BUILD)/$*.log || echo "exit status $$code")" \
	        "$$(grep -o 'failed assertion [^ ]*' $(FORMAL_BUILD)/$*.log | sort -u | tr '\n' ' ')" \
	        "(log $(FORMAL_BUILD)/$*.log)" > $@; \
	    fi
