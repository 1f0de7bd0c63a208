# Shared parts of the unit testbenches, in tests/unit/common: the bench clock with its
# cycle watchdog (tb_clock.sv), the frame-side harness of frame out and the write queue
# (tb_frame_side.sv), the includes for reports, random draws, bench time and vector replay
# (*.svh), and the helpers of the vector generators (unit_vectors.py). Every unit bench
# build compiles UNIT_COMMON_SOURCES and finds the includes in UNIT_COMMON_DIR.

UNIT_COMMON_DIR := $(ROOT)/tests/unit/common
UNIT_COMMON_SOURCES := $(UNIT_COMMON_DIR)/tb_clock.sv
UNIT_COMMON_INCLUDES := $(sort $(wildcard $(UNIT_COMMON_DIR)/*.svh))
UNIT_FRAME_SIDE := $(UNIT_COMMON_DIR)/tb_frame_side.sv
UNIT_VECTORS_PY := $(UNIT_COMMON_DIR)/unit_vectors.py
