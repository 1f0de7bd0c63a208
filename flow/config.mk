# OpenROAD-flow-scripts settings for usher-demod on IHP SG13G2, at the default parameters.
# Run through make synth (flow/flow.mk), which puts the flow's WORK_HOME under build/.

USHER_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = usher_demod
export DESIGN_NICKNAME = usher_demod

# Sources come from the RTL file list; USHER_IMPL selects the library clock gate and
# the SRAM macros inside the wrappers.
export VERILOG_FILES = $(addprefix $(USHER_ROOT)/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*+/d' $(USHER_ROOT)/rtl/usher_demod.f))
export VERILOG_INCLUDE_DIRS = $(USHER_ROOT)/rtl
export VERILOG_DEFINES = -DUSHER_IMPL
export SDC_FILE = $(USHER_ROOT)/flow/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# -noabc keeps ABC out of Yosys's generic synth command, so gates are mapped only by the
# flow's timing-driven ABC step (clock period target, Kogge-Stone carry map).
export SYNTH_ARGS = -noabc

export CORNERS = slow fast

# The frame buffer at the defaults: one 4096 x 16 single-port SRAM macro. The PDK has
# its fast corner at -55 C, the standard cells' at -40 C; both are the nearest there are.
USHER_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
USHER_SRAM = RM_IHPSG13_1P_4096x16_c3_bm_bist
export ADDITIONAL_LEFS = $(USHER_SRAM_DIR)/lef/$(USHER_SRAM).lef
export ADDITIONAL_SLOW_LIBS = $(USHER_SRAM_DIR)/lib/$(USHER_SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(USHER_SRAM_DIR)/lib/$(USHER_SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(USHER_SRAM_DIR)/lib/$(USHER_SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_GDS = $(USHER_SRAM_DIR)/gds/$(USHER_SRAM).gds

# make synth measures about 0.58 mm2 of standard cells beside one 417 x 618 um macro
# (0.26 mm2); placement buffers add about a fifth and the macro's halo 0.09 mm2, about
# 1.05 mm2 in all: under 50 % of this core, so that the placement density target of the
# platform (65 %) holds and routing is not congested. The power ring needs the core 20 um
# inside the die.
export DIE_AREA = 0 0 1500 1500
export CORE_AREA = 20 20 1480 1480

# The platform grid plus Metal5 straps over the macro to its Metal4 supply pins.
export PDN_TCL = $(USHER_ROOT)/flow/pdn.tcl

# Detailed routing: a first run with the platform's settings left 28,049 router faults
# after its first pass (Metal2 spacing and shorts at the cells' pins) and was still far
# from clean after the next. Two sites of padding either side of each cell in global
# placement and one in detailed placement give the router room at the pins; the global
# router reserves more of each layer (flow/fastroute.tcl).
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
export FASTROUTE_TCL = $(USHER_ROOT)/flow/fastroute.tcl

# Hold repair aims 0.1 ns above zero: after clock-tree synthesis the fast corner held by
# only 0.03 ns, and routed parasitics move the figures.
export HOLD_SLACK_MARGIN = 0.1
