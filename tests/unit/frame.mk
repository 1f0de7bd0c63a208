# Unit tests of the frame units: frame sync, Fletcher-32, frame buffer with frame out (and
# its write queue under the worst-case word pattern), the FIFO module, the status unit,
# and the RAM and clock-gate wrappers. Verilator runs use random initial state, assertions and
# the bound checkers; Icarus runs have no checkers (no bind).

FRAME_BUILD := $(BUILD)/unit_frame
FRAME_UNIT := $(ROOT)/tests/unit
FRAME_SEEDS := $(ROOT)/tests/cases/frame_seeds.txt
FRAME_MODEL := $(ROOT)/tests/model/usher_model.py
FRAME_CHECKERS := $(ROOT)/tests/checkers/usher_frame_buffer_checker.sv \
    $(ROOT)/tests/checkers/usher_frame_out_checker.sv $(ROOT)/tests/checkers/usher_bind_frame.sv \
    $(ROOT)/tests/checkers/usher_fifo_checker.sv
FIFO_CHECKER := $(ROOT)/tests/checkers/usher_fifo_checker.sv
STATUS_CHECKER := $(ROOT)/tests/checkers/usher_status_checker.sv

# A seed named in the seeds file; a missing name stops the build.
frame_seed = $(or $(shell awk '$$1 == "$(1)" { print $$2 }' $(FRAME_SEEDS)),$(error no seed $(1) in $(FRAME_SEEDS)))
FRAME_INIT_SEED := $(call frame_seed,verilator-initial)
FRAME_RANDOM_INIT := +verilator+rand+reset+2 +verilator+seed+$(FRAME_INIT_SEED)

# Verilator bench: $(1) build name, $(2) top module, $(3) sources, $(4) parameter flags
define frame_verilate
$(FRAME_BUILD)/$(1)/obj/V$(2): $(3) $(UNIT_COMMON_SOURCES) $(UNIT_COMMON_INCLUDES) \
    $(wildcard $(RTL_INCDIR)/*.vh)
	@mkdir -p $(FRAME_BUILD)/$(1)
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) -I$(RTL_INCDIR) -I$(UNIT_COMMON_DIR) --top-module $(2) $(4) \
	    -Mdir $(FRAME_BUILD)/$(1)/obj -o V$(2) $(3) $(UNIT_COMMON_SOURCES) > $(FRAME_BUILD)/$(1)/build.log 2>&1 \
	    || (tail -40 $(FRAME_BUILD)/$(1)/build.log; exit 1)
endef

# Icarus bench: $(1) build name, $(2) top module, $(3) sources, $(4) parameter flags
define frame_icarus
$(FRAME_BUILD)/$(1)/$(2).vvp: $(3) $(UNIT_COMMON_SOURCES) $(UNIT_COMMON_INCLUDES) \
    $(wildcard $(RTL_INCDIR)/*.vh)
	@mkdir -p $(FRAME_BUILD)/$(1)
	@$(IVERILOG) -I$(RTL_INCDIR) -I$(UNIT_COMMON_DIR) -s $(2) $(4) -o $$@ $(3) $(UNIT_COMMON_SOURCES)
endef

FRAME_RTL = $(ROOT)/rtl/usher_$(1).v

# ---------------------------------------------------------------- frame sync
FRAME_SYNC_SRC := $(FRAME_UNIT)/frame_sync/tb_frame_sync.sv $(call FRAME_RTL,frame_sync)
FRAME_SYNC_GEN := $(FRAME_UNIT)/frame_sync/gen_frame_sync.py

# variant: build name, parameters for the bench, parameters for the generator, seed name
FRAME_SYNC_VARIANTS := default p0 p7
frame_sync_default_G := -GMAXLEN=256 -GSYNC_ERRS=2 -GMISS_LIMIT=3
frame_sync_default_P := -Ptb_frame_sync.MAXLEN=256 -Ptb_frame_sync.SYNC_ERRS=2 -Ptb_frame_sync.MISS_LIMIT=3
frame_sync_default_ARGS := MAXLEN=256 SYNC_ERRS=2 MISS_LIMIT=3 SEED_NAME=frame-sync
frame_sync_p0_G := -GMAXLEN=1 -GSYNC_ERRS=0 -GMISS_LIMIT=1
frame_sync_p0_P := -Ptb_frame_sync.MAXLEN=1 -Ptb_frame_sync.SYNC_ERRS=0 -Ptb_frame_sync.MISS_LIMIT=1
frame_sync_p0_ARGS := MAXLEN=1 SYNC_ERRS=0 MISS_LIMIT=1 SEED_NAME=frame-sync-variant
frame_sync_p7_G := -GMAXLEN=1024 -GSYNC_ERRS=7 -GMISS_LIMIT=15
frame_sync_p7_ARGS := MAXLEN=1024 SYNC_ERRS=7 MISS_LIMIT=15 SEED_NAME=frame-sync-variant

define frame_sync_variant
$(FRAME_BUILD)/frame_sync_$(1)/vectors.txt: $(FRAME_SYNC_GEN) $(FRAME_MODEL) $(FRAME_SEEDS)
	@mkdir -p $$(@D)
	@$(PYTHON) $(FRAME_SYNC_GEN) $$@ $(frame_sync_$(1)_ARGS)
$(call frame_verilate,frame_sync_$(1),tb_frame_sync,$(FRAME_SYNC_SRC),$(frame_sync_$(1)_G))
endef
$(foreach variant,$(FRAME_SYNC_VARIANTS),$(eval $(call frame_sync_variant,$(variant))))
$(eval $(call frame_icarus,frame_sync_default,tb_frame_sync,$(FRAME_SYNC_SRC),$(frame_sync_default_P)))
$(eval $(call frame_icarus,frame_sync_p0,tb_frame_sync,$(FRAME_SYNC_SRC),$(frame_sync_p0_P)))

TESTS += unit_frame_sync unit_frame_sync_p0 unit_frame_sync_p7 unit_frame_sync_icarus unit_frame_sync_p0_icarus
$(RESULTS)/unit_frame_sync.status: $(FRAME_BUILD)/frame_sync_default/obj/Vtb_frame_sync $(FRAME_BUILD)/frame_sync_default/vectors.txt
	@$(RUN_TEST) unit_frame_sync $< +vectors=$(FRAME_BUILD)/frame_sync_default/vectors.txt $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_sync_p0.status: $(FRAME_BUILD)/frame_sync_p0/obj/Vtb_frame_sync $(FRAME_BUILD)/frame_sync_p0/vectors.txt
	@$(RUN_TEST) unit_frame_sync_p0 $< +vectors=$(FRAME_BUILD)/frame_sync_p0/vectors.txt $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_sync_p7.status: $(FRAME_BUILD)/frame_sync_p7/obj/Vtb_frame_sync $(FRAME_BUILD)/frame_sync_p7/vectors.txt
	@$(RUN_TEST) unit_frame_sync_p7 $< +vectors=$(FRAME_BUILD)/frame_sync_p7/vectors.txt $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_sync_icarus.status: $(FRAME_BUILD)/frame_sync_default/tb_frame_sync.vvp $(FRAME_BUILD)/frame_sync_default/vectors.txt
	@$(RUN_TEST) unit_frame_sync_icarus $(VVP) -n $< +vectors=$(FRAME_BUILD)/frame_sync_default/vectors.txt
$(RESULTS)/unit_frame_sync_p0_icarus.status: $(FRAME_BUILD)/frame_sync_p0/tb_frame_sync.vvp $(FRAME_BUILD)/frame_sync_p0/vectors.txt
	@$(RUN_TEST) unit_frame_sync_p0_icarus $(VVP) -n $< +vectors=$(FRAME_BUILD)/frame_sync_p0/vectors.txt

# ---------------------------------------------------------------- Fletcher-32
FLETCHER_SRC := $(FRAME_UNIT)/fletcher/tb_fletcher.sv $(call FRAME_RTL,fletcher)
FLETCHER_FIXTURE := $(ROOT)/tests/fixtures/fletcher32_vectors.txt

$(FRAME_BUILD)/fletcher/vectors.txt: $(FRAME_UNIT)/fletcher/gen_fletcher.py $(FLETCHER_FIXTURE) $(FRAME_MODEL) $(FRAME_SEEDS)
	@mkdir -p $(@D)
	@$(PYTHON) $(FRAME_UNIT)/fletcher/gen_fletcher.py $(FLETCHER_FIXTURE) $@
$(eval $(call frame_verilate,fletcher,tb_fletcher,$(FLETCHER_SRC),))
$(eval $(call frame_icarus,fletcher,tb_fletcher,$(FLETCHER_SRC),))

TESTS += unit_fletcher unit_fletcher_icarus
$(RESULTS)/unit_fletcher.status: $(FRAME_BUILD)/fletcher/obj/Vtb_fletcher $(FRAME_BUILD)/fletcher/vectors.txt
	@$(RUN_TEST) unit_fletcher $< +vectors=$(FRAME_BUILD)/fletcher/vectors.txt $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_fletcher_icarus.status: $(FRAME_BUILD)/fletcher/tb_fletcher.vvp $(FRAME_BUILD)/fletcher/vectors.txt
	@$(RUN_TEST) unit_fletcher_icarus $(VVP) -n $< +vectors=$(FRAME_BUILD)/fletcher/vectors.txt

# ---------------------------------------------------------------- frame buffer with frame out
FRAME_OUT_RTL := $(call FRAME_RTL,frame_buffer) $(call FRAME_RTL,frame_out) $(call FRAME_RTL,ram_1p) \
    $(call FRAME_RTL,clock_gate) $(call FRAME_RTL,fifo) $(call FRAME_RTL,out_reg)
FRAME_OUT_TB := $(FRAME_UNIT)/frame_out/tb_frame_out.sv $(UNIT_FRAME_SIDE)
FRAME_OUT_SEED := $(call frame_seed,frame-buffer)
FRAME_OUT_SMALL_SEED := $(call frame_seed,frame-buffer-small)

$(eval $(call frame_verilate,frame_out,tb_frame_out,$(FRAME_OUT_TB) $(FRAME_OUT_RTL) $(FRAME_CHECKERS),-GCHANNELS=8 -GMAXLEN=256))
$(eval $(call frame_verilate,frame_out_small,tb_frame_out,$(FRAME_OUT_TB) $(FRAME_OUT_RTL) $(FRAME_CHECKERS),-GCHANNELS=3 -GMAXLEN=5))
$(eval $(call frame_verilate,frame_out_one,tb_frame_out,$(FRAME_OUT_TB) $(FRAME_OUT_RTL) $(FRAME_CHECKERS),-GCHANNELS=1 -GMAXLEN=1))
# The directed case of words closer than the specification's spacing (+queue_full) breaks
# the bound that the frame buffer checker asserts, so it runs in builds without checkers.
$(eval $(call frame_verilate,frame_out_unbound,tb_frame_out,$(FRAME_OUT_TB) $(FRAME_OUT_RTL),-GCHANNELS=8 -GMAXLEN=256))
$(eval $(call frame_icarus,frame_out,tb_frame_out,$(FRAME_OUT_TB) $(FRAME_OUT_RTL),-Ptb_frame_out.CHANNELS=8 -Ptb_frame_out.MAXLEN=256))
$(eval $(call frame_icarus,frame_out_small,tb_frame_out,$(FRAME_OUT_TB) $(FRAME_OUT_RTL),-Ptb_frame_out.CHANNELS=3 -Ptb_frame_out.MAXLEN=5))

TESTS += unit_frame_out unit_frame_out_small unit_frame_out_one unit_frame_out_queue_full \
    unit_frame_out_icarus unit_frame_out_small_icarus
$(RESULTS)/unit_frame_out.status: $(FRAME_BUILD)/frame_out/obj/Vtb_frame_out
	@$(RUN_TEST) unit_frame_out $< +seed=$(FRAME_OUT_SEED) +figures $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_out_small.status: $(FRAME_BUILD)/frame_out_small/obj/Vtb_frame_out
	@$(RUN_TEST) unit_frame_out_small $< +seed=$(FRAME_OUT_SMALL_SEED) $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_out_one.status: $(FRAME_BUILD)/frame_out_one/obj/Vtb_frame_out
	@$(RUN_TEST) unit_frame_out_one $< +seed=$(FRAME_OUT_SMALL_SEED) $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_out_queue_full.status: $(FRAME_BUILD)/frame_out_unbound/obj/Vtb_frame_out
	@$(RUN_TEST) unit_frame_out_queue_full $< +seed=$(FRAME_OUT_SEED) +queue_full $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_out_icarus.status: $(FRAME_BUILD)/frame_out/tb_frame_out.vvp
	@$(RUN_TEST) unit_frame_out_icarus $(VVP) -n $< +seed=$(FRAME_OUT_SEED) +queue_full
$(RESULTS)/unit_frame_out_small_icarus.status: $(FRAME_BUILD)/frame_out_small/tb_frame_out.vvp
	@$(RUN_TEST) unit_frame_out_small_icarus $(VVP) -n $< +seed=$(FRAME_OUT_SMALL_SEED) +queue_full

# Deliberate test bugs: each checker must fire on a broken copy of the RTL in the build
# folder. Eighteen Verilator builds, so run by `make frame-planted`, not by `make test`.
FRAME_PLANTED_GEN := $(FRAME_UNIT)/frame_out/gen_planted.py
FRAME_PLANTED_DIR := $(FRAME_BUILD)/planted
FRAME_PLANTED := fb_read_grant fb_page_state fb_desc_count fb_take_full fb_release_lost fb_desc_unstable \
    fb_free_wrong_page fb_overrun_lost \
    fo_valid_drop fo_payload_unstable fo_sum_ok_every_word fo_first_every_word fo_free_early fo_read_no_desc \
    fo_read_slow fo_start_busy fifo_ready_full fifo_entry_select

define frame_planted_rule
$(FRAME_PLANTED_DIR)/$(1)/run.rc: $(FRAME_PLANTED_GEN) $(FRAME_OUT_TB) $(FRAME_OUT_RTL) $(FRAME_CHECKERS) \
    $(UNIT_COMMON_SOURCES) $(UNIT_COMMON_INCLUDES)
	@rm -rf $(FRAME_PLANTED_DIR)/$(1) && mkdir -p $(FRAME_PLANTED_DIR)/$(1)
	@$(PYTHON) $(FRAME_PLANTED_GEN) apply $(ROOT)/rtl $(FRAME_PLANTED_DIR) $(1)
	@sources="$(FRAME_OUT_TB) $(UNIT_COMMON_SOURCES) $(FRAME_CHECKERS)"; \
	for file in $(FRAME_OUT_RTL); do \
	    if [ -f $(FRAME_PLANTED_DIR)/$(1)/$$$$(basename $$$$file) ]; then \
	        sources="$$$$sources $(FRAME_PLANTED_DIR)/$(1)/$$$$(basename $$$$file)"; \
	    else sources="$$$$sources $$$$file"; fi; \
	done; \
	if $(VERILATOR) $(VERILATOR_TB_FLAGS) -I$(RTL_INCDIR) -I$(UNIT_COMMON_DIR) --top-module tb_frame_out -GCHANNELS=8 -GMAXLEN=256 \
	    -Mdir $(FRAME_PLANTED_DIR)/$(1)/obj -o Vtb_frame_out $$$$sources > $(FRAME_PLANTED_DIR)/$(1)/build.log 2>&1; then \
	    $(FRAME_PLANTED_DIR)/$(1)/obj/Vtb_frame_out +seed=$(FRAME_OUT_SEED) $(FRAME_RANDOM_INIT) \
	        > $(FRAME_PLANTED_DIR)/$(1)/run.log 2>&1; echo $$$$? > $$@; \
	else echo build-failed > $$@; fi
endef
$(foreach bug,$(FRAME_PLANTED),$(eval $(call frame_planted_rule,$(bug))))

$(RESULTS)/unit_frame_checkers.status: $(foreach bug,$(FRAME_PLANTED),$(FRAME_PLANTED_DIR)/$(bug)/run.rc)
	@$(RUN_TEST) unit_frame_checkers $(PYTHON) $(FRAME_PLANTED_GEN) verdict $(FRAME_PLANTED_DIR) $(FRAME_PLANTED)

.PHONY: frame-planted
frame-planted: $(RESULTS)/unit_frame_checkers.status
	@cat $(RESULTS)/unit_frame_checkers.log

# ---------------------------------------------------------------- write queue and gapless output
# The worst-case word pattern of the specification at CHANNELS 16, MAXLEN 256 (7.3 million
# cycles) runs in Verilator only; Icarus runs the small variant with 3 random frames per
# channel instead of 12, for time (about 12,000 cycles a second).
FRAME_QUEUE_TB := $(FRAME_UNIT)/frame_queue/tb_frame_queue.sv $(UNIT_FRAME_SIDE)
FRAME_QUEUE_RTL := $(FRAME_OUT_RTL) $(filter-out $(FRAME_OUT_RTL),$(call FRAME_RTL,fifo))
FRAME_QUEUE_SEED := $(call frame_seed,frame-queue)

$(eval $(call frame_verilate,frame_queue,tb_frame_queue,$(FRAME_QUEUE_TB) $(FRAME_QUEUE_RTL) $(FRAME_CHECKERS),-GCHANNELS=16 -GMAXLEN=256))
$(eval $(call frame_verilate,frame_queue_small,tb_frame_queue,$(FRAME_QUEUE_TB) $(FRAME_QUEUE_RTL) $(FRAME_CHECKERS),-GCHANNELS=3 -GMAXLEN=5))
$(eval $(call frame_icarus,frame_queue_small,tb_frame_queue,$(FRAME_QUEUE_TB) $(FRAME_QUEUE_RTL),-Ptb_frame_queue.CHANNELS=3 -Ptb_frame_queue.MAXLEN=5))

TESTS += unit_frame_queue unit_frame_queue_small unit_frame_queue_small_icarus
$(RESULTS)/unit_frame_queue.status: $(FRAME_BUILD)/frame_queue/obj/Vtb_frame_queue
	@$(RUN_TEST) unit_frame_queue $< +seed=$(FRAME_QUEUE_SEED) +figures $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_queue_small.status: $(FRAME_BUILD)/frame_queue_small/obj/Vtb_frame_queue
	@$(RUN_TEST) unit_frame_queue_small $< +seed=$(FRAME_QUEUE_SEED) $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_frame_queue_small_icarus.status: $(FRAME_BUILD)/frame_queue_small/tb_frame_queue.vvp
	@$(RUN_TEST) unit_frame_queue_small_icarus $(VVP) -n $< +seed=$(FRAME_QUEUE_SEED) +random_frames=3

# ---------------------------------------------------------------- FIFO module
FIFO_SRC := $(FRAME_UNIT)/fifo/tb_fifo.sv $(FRAME_UNIT)/fifo/tb_fifo_lane.sv $(call FRAME_RTL,fifo) \
    $(call FRAME_RTL,clock_gate)
FIFO_SEED := $(call frame_seed,fifo)

$(eval $(call frame_verilate,fifo,tb_fifo,$(FIFO_SRC) $(FIFO_CHECKER),))
$(eval $(call frame_icarus,fifo,tb_fifo,$(FIFO_SRC),))

TESTS += unit_fifo unit_fifo_icarus
$(RESULTS)/unit_fifo.status: $(FRAME_BUILD)/fifo/obj/Vtb_fifo
	@$(RUN_TEST) unit_fifo $< +seed=$(FIFO_SEED) $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_fifo_icarus.status: $(FRAME_BUILD)/fifo/tb_fifo.vvp
	@$(RUN_TEST) unit_fifo_icarus $(VVP) -n $< +seed=$(FIFO_SEED)

# ---------------------------------------------------------------- status unit
STATUS_SRC := $(FRAME_UNIT)/status/tb_status.sv $(call FRAME_RTL,status) $(call FRAME_RTL,fifo) \
    $(call FRAME_RTL,clock_gate) $(call FRAME_RTL,out_reg)
STATUS_SEED := $(call frame_seed,status)

$(eval $(call frame_verilate,status,tb_status,$(STATUS_SRC) $(STATUS_CHECKER) $(FIFO_CHECKER),))
$(eval $(call frame_icarus,status,tb_status,$(STATUS_SRC),))

TESTS += unit_status unit_status_icarus
$(RESULTS)/unit_status.status: $(FRAME_BUILD)/status/obj/Vtb_status
	@$(RUN_TEST) unit_status $< +seed=$(STATUS_SEED) $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_status_icarus.status: $(FRAME_BUILD)/status/tb_status.vvp
	@$(RUN_TEST) unit_status_icarus $(VVP) -n $< +seed=$(STATUS_SEED)

# ---------------------------------------------------------------- RAM and clock-gate wrappers
RAM_1P_SRC := $(FRAME_UNIT)/ram_1p/tb_usher_ram_1p.sv $(call FRAME_RTL,ram_1p)
CLOCK_GATE_SRC := $(FRAME_UNIT)/clock_gate/tb_usher_clock_gate.sv $(call FRAME_RTL,clock_gate)
RAM_1P_SEED := $(call frame_seed,ram-1p)
CLOCK_GATE_SEED := $(call frame_seed,clock-gate)

$(eval $(call frame_verilate,ram_1p,tb_usher_ram_1p,$(RAM_1P_SRC),-GSEED=$(RAM_1P_SEED)))
$(eval $(call frame_verilate,ram_1p_odd,tb_usher_ram_1p,$(RAM_1P_SRC),-GSEED=$(RAM_1P_SEED) -GDEPTH=40 -GWIDTH=20))
$(eval $(call frame_icarus,ram_1p,tb_usher_ram_1p,$(RAM_1P_SRC),-Ptb_usher_ram_1p.SEED=$(RAM_1P_SEED)))
# The bench's unsynchronized enable moves use delays of at least 0.5 ns, never zero.
$(eval $(call frame_verilate,clock_gate,tb_usher_clock_gate,$(CLOCK_GATE_SRC),-GSEED=$(CLOCK_GATE_SEED) --no-sched-zero-delay))
$(eval $(call frame_icarus,clock_gate,tb_usher_clock_gate,$(CLOCK_GATE_SRC),-Ptb_usher_clock_gate.SEED=$(CLOCK_GATE_SEED)))

TESTS += unit_ram_1p unit_ram_1p_odd unit_ram_1p_icarus unit_clock_gate unit_clock_gate_icarus
$(RESULTS)/unit_ram_1p.status: $(FRAME_BUILD)/ram_1p/obj/Vtb_usher_ram_1p
	@$(RUN_TEST) unit_ram_1p $< $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_ram_1p_odd.status: $(FRAME_BUILD)/ram_1p_odd/obj/Vtb_usher_ram_1p
	@$(RUN_TEST) unit_ram_1p_odd $< $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_ram_1p_icarus.status: $(FRAME_BUILD)/ram_1p/tb_usher_ram_1p.vvp
	@$(RUN_TEST) unit_ram_1p_icarus $(VVP) -n $<
$(RESULTS)/unit_clock_gate.status: $(FRAME_BUILD)/clock_gate/obj/Vtb_usher_clock_gate
	@$(RUN_TEST) unit_clock_gate $< $(FRAME_RANDOM_INIT)
$(RESULTS)/unit_clock_gate_icarus.status: $(FRAME_BUILD)/clock_gate/tb_usher_clock_gate.vvp
	@$(RUN_TEST) unit_clock_gate_icarus $(VVP) -n $<
