# usher-demod build: lint, test and elab are the CI checks (make lint test elab);
# format rewrites the sources in the house format; synth and pnr come from flow/flow.mk,
# gls-synth, gls-routed, gls-xprop and power from tests/gls/gls.mk.

SHELL := /bin/bash
.DEFAULT_GOAL := all

# ---------------------------------------------------------------------------------------
# Variables that the test fragments (tests/*.mk, tests/*/*.mk) use
# ---------------------------------------------------------------------------------------
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build
RESULTS := $(BUILD)/results
PYTHON := python3

RTL_FILELIST := $(ROOT)/rtl/usher_demod.f
RTL_SOURCES := $(addprefix $(ROOT)/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*+/d' $(RTL_FILELIST)))
RTL_INCDIR := $(ROOT)/rtl

VERILATOR := verilator
VERILATOR_TB_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
    -Wno-lint -Wno-style --build-jobs 2
IVERILOG := iverilog -g2012
VVP := vvp
RUN_TEST := $(ROOT)/tests/run_test.sh

# Per-test time limit in seconds, read by run_test.sh
TEST_TIMEOUT ?= 900
export RESULTS TEST_TIMEOUT

JOBS ?= $(shell nproc 2>/dev/null || echo 2)

# ---------------------------------------------------------------------------------------
# Tool settings of the checks
# ---------------------------------------------------------------------------------------
TOP := usher_demod
LINT_WAIVERS := rtl/lint_waivers.vlt
# Channel counts checked besides the default: both ends of the legal range
SWEEP_CHANNELS := 1 16
# Lint also runs at both ends of the other width parameters and at a MAXLEN that is not a
# power of two, as NAME-value
LINT_SWEEP := $(addprefix CHANNELS-,$(SWEEP_CHANNELS)) SMP_W-8 SMP_W-16 MAXLEN-300 PHASE_W-20 PHASE_W-28
# Illegal channel counts that must stop elaboration
ILLEGAL_CHANNELS := 0 17
# usher_mod, the first companion block: lint at both ends of every parameter range, elab at
# the defaults and at buffer sizes of flops and of both SRAM macro shapes, and every value
# just outside a range must stop elaboration; as NAME-value
USHER_MOD_TOP := usher_mod
USHER_MOD_FILES := rtl/usher_mod.f
MOD_LINT_SWEEP := SMP_W-8 SMP_W-16 PHASE_W-20 PHASE_W-28 DCO_TABLE_W-6 DCO_TABLE_W-12 \
    MAXLEN-1 MAXLEN-300 MAXLEN-1024 CLK_DIV-2 CLK_DIV-64
MOD_ELAB_SWEEP := default MAXLEN-1 MAXLEN-300 MAXLEN-1024 CLK_DIV-2 CLK_DIV-64
MOD_ILLEGAL := SMP_W-7 SMP_W-17 PHASE_W-19 PHASE_W-29 DCO_TABLE_W-5 DCO_TABLE_W-13 \
    MAXLEN-0 MAXLEN-1025 CLK_DIV-1 CLK_DIV-65

# The one place for the source format; the RTL is written in this format
VERIBLE_FORMAT_FLAGS := --column_limit=100 --indentation_spaces=2 --wrap_spaces=4
FORMAT_SOURCES := $(shell cd $(ROOT) && ls rtl/*.v rtl/*.vh && find tests -name '*.sv' -o -name '*.svh' | sort)

YOSYS := yosys
ELAB_SCRIPT := flow/elab.tcl
ELAB_BUILD := $(BUILD)/infra/elab

.PHONY: all
all: lint test elab

# ---------------------------------------------------------------------------------------
# Test fragments and the implementation flow
# ---------------------------------------------------------------------------------------
TESTS :=
include $(sort $(wildcard $(ROOT)/tests/*.mk $(ROOT)/tests/*/*.mk))

# flow/flow.mk provides synth and pnr (OpenROAD-flow-scripts); they are not part of CI.
-include $(ROOT)/flow/flow.mk
ifeq ($(wildcard $(ROOT)/flow/flow.mk),)
.PHONY: synth pnr
synth pnr:
	@echo "FAIL $@: flow/flow.mk is not in this tree"; exit 1
endif

# ---------------------------------------------------------------------------------------
# lint: Verilator -Wall and slang (default parameters and the LINT_SWEEP), Verible format
# ---------------------------------------------------------------------------------------
LINT_CHECKS := lint-verilator lint-slang $(addprefix lint-verilator-,$(LINT_SWEEP)) \
    $(addprefix lint-slang-,$(LINT_SWEEP)) lint-format
MOD_LINT_CHECKS := lint-mod-verilator lint-mod-slang $(addprefix lint-mod-verilator-,$(MOD_LINT_SWEEP)) \
    $(addprefix lint-mod-slang-,$(MOD_LINT_SWEEP))
LINT_CHECKS += $(MOD_LINT_CHECKS)

.PHONY: lint $(LINT_CHECKS)
lint:
	@$(MAKE) --no-print-directory -k -f $(ROOT)/Makefile $(LINT_CHECKS) \
	    && echo "PASS lint: $(LINT_CHECKS)" \
	    || { echo "FAIL lint: see the FAIL lines above"; exit 1; }

# $(1): parameter override, empty for the defaults; $(2) file list and $(3) top module,
# usher_demod's when empty
define LINT_VERILATOR
	@cd $(ROOT) && $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(or $(2),rtl/usher_demod.f) \
	    --top-module $(or $(3),$(TOP)) $(1) && echo "PASS $@" || { echo "FAIL $@"; exit 1; }
endef

# slang exits 0 on warnings, so its closing line is checked as well
define LINT_SLANG
	@cd $(ROOT) && out=$$(slang -f $(or $(2),rtl/usher_demod.f) --top $(or $(3),$(TOP)) $(1) 2>&1); \
	    rc=$$?; printf '%s\n' "$$out"; \
	    if [ $$rc -eq 0 ] && printf '%s\n' "$$out" | grep -q '^Build succeeded: 0 errors, 0 warnings$$'; \
	    then echo "PASS $@"; else echo "FAIL $@: slang must report 0 errors and 0 warnings"; exit 1; fi
endef

lint-verilator:
	$(call LINT_VERILATOR,)

$(addprefix lint-verilator-,$(LINT_SWEEP)): lint-verilator-%:
	$(call LINT_VERILATOR,-G$(subst -,=,$*))

lint-slang:
	$(call LINT_SLANG,)

$(addprefix lint-slang-,$(LINT_SWEEP)): lint-slang-%:
	$(call LINT_SLANG,-G $(subst -,=,$*))

lint-mod-verilator:
	$(call LINT_VERILATOR,,$(USHER_MOD_FILES),$(USHER_MOD_TOP))

$(addprefix lint-mod-verilator-,$(MOD_LINT_SWEEP)): lint-mod-verilator-%:
	$(call LINT_VERILATOR,-G$(subst -,=,$*),$(USHER_MOD_FILES),$(USHER_MOD_TOP))

lint-mod-slang:
	$(call LINT_SLANG,,$(USHER_MOD_FILES),$(USHER_MOD_TOP))

$(addprefix lint-mod-slang-,$(MOD_LINT_SWEEP)): lint-mod-slang-%:
	$(call LINT_SLANG,-G $(subst -,=,$*),$(USHER_MOD_FILES),$(USHER_MOD_TOP))

# verible-verilog-format --verify exits 0 on a file it cannot parse, so anything it prints
# other than "Needs formatting" fails the check as well.
lint-format:
	@cd $(ROOT) && command -v verible-verilog-format > /dev/null \
	    || { echo "FAIL $@: verible-verilog-format not found"; exit 1; }; \
	    bad=0; broken=0; for file in $(FORMAT_SOURCES); do \
	      message=$$(verible-verilog-format --verify $(VERIBLE_FORMAT_FLAGS) "$$file" 2>&1 > /dev/null); \
	      code=$$?; \
	      if [ $$code -eq 0 ] && [ -z "$$message" ]; then continue; \
	      elif [ "$$message" = "$$file: Needs formatting." ]; then \
	        echo "  not in format: $$file"; bad=$$((bad + 1)); \
	      else echo "  cannot check $$file (exit status $$code): $$message"; broken=$$((broken + 1)); fi; \
	    done; \
	    if [ $$bad -eq 0 ] && [ $$broken -eq 0 ]; then echo "PASS $@: $(words $(FORMAT_SOURCES)) files"; \
	    else echo "FAIL $@: of $(words $(FORMAT_SOURCES)) files, $$bad need 'make format'" \
	      "and $$broken could not be checked"; exit 1; fi

# ---------------------------------------------------------------------------------------
# format: rewrite every RTL and testbench source in the house format
# ---------------------------------------------------------------------------------------
.PHONY: format
format:
	cd $(ROOT) && verible-verilog-format --inplace $(VERIBLE_FORMAT_FLAGS) $(FORMAT_SOURCES)

# ---------------------------------------------------------------------------------------
# elab: Yosys (read_slang) elaborates the whole design in both views at CHANNELS 8, 1, 16
# and checks latches, logic loops and drivers (flow/elab.tcl); illegal CHANNELS must fail.
# usher_mod likewise at MOD_ELAB_SWEEP, and each of MOD_ILLEGAL must fail.
# ---------------------------------------------------------------------------------------
ELAB_RUNS := $(foreach view,sim impl,$(foreach channels,8 $(SWEEP_CHANNELS),elab-$(view)-$(channels)))
ELAB_ILLEGAL := $(addprefix elab-illegal-,$(ILLEGAL_CHANNELS))
MOD_ELAB_RUNS := $(foreach view,sim impl,$(foreach setting,$(MOD_ELAB_SWEEP),elab-mod-$(view)-$(setting)))
MOD_ELAB_ILLEGAL := $(addprefix elab-mod-illegal-,$(MOD_ILLEGAL))
ELAB_CHECKS := $(ELAB_RUNS) $(ELAB_ILLEGAL) $(MOD_ELAB_RUNS) $(MOD_ELAB_ILLEGAL)

.PHONY: elab $(ELAB_CHECKS)
elab:
	@$(MAKE) --no-print-directory -k -f $(ROOT)/Makefile $(ELAB_CHECKS) \
	    && echo "PASS elab: $(ELAB_CHECKS)" \
	    || { echo "FAIL elab: see the FAIL lines above"; exit 1; }

# $(1): view (sim or impl), $(2): CHANNELS, NAME=value or default; $(3) top module and
# $(4) file list, usher_demod's when empty
define ELAB_RUN
	@mkdir -p $(ELAB_BUILD)
	@cd $(ROOT) && TMPDIR=/tmp $(YOSYS) -q -l $(ELAB_BUILD)/$@.log \
	    -p "tcl $(ELAB_SCRIPT) $(1) $(2) $(ELAB_BUILD) $(3) $(4)" > /dev/null 2>&1 \
	    && grep '^ELAB' $(ELAB_BUILD)/$@.log && echo "PASS $@" \
	    || { grep '^ELAB' $(ELAB_BUILD)/$@.log; \
	         grep '^Warning' $(ELAB_BUILD)/$@.log | sed -E 's/ \[[0-9]+\]:?$$//' | uniq -c; \
	         grep '^ERROR' $(ELAB_BUILD)/$@.log; \
	         echo "FAIL $@: see $(ELAB_BUILD)/$@.log"; exit 1; }
endef

$(filter elab-sim-%,$(ELAB_RUNS)): elab-sim-%:
	$(call ELAB_RUN,sim,$*)

$(filter elab-impl-%,$(ELAB_RUNS)): elab-impl-%:
	$(call ELAB_RUN,impl,$*)

$(filter elab-mod-sim-%,$(MOD_ELAB_RUNS)): elab-mod-sim-%:
	$(call ELAB_RUN,sim,$(subst -,=,$*),$(USHER_MOD_TOP),$(USHER_MOD_FILES))

$(filter elab-mod-impl-%,$(MOD_ELAB_RUNS)): elab-mod-impl-%:
	$(call ELAB_RUN,impl,$(subst -,=,$*),$(USHER_MOD_TOP),$(USHER_MOD_FILES))

# The top level stops elaboration on an unknown module named for the parameter; a run
# that fails for another reason (or elaborates) fails this check.
$(ELAB_ILLEGAL): elab-illegal-%:
	@mkdir -p $(ELAB_BUILD)
	@cd $(ROOT) && if TMPDIR=/tmp $(YOSYS) -q -l $(ELAB_BUILD)/$@.log \
	    -p "read_slang -f rtl/usher_demod.f --top $(TOP) -G CHANNELS=$*" > /dev/null 2>&1; then \
	      echo "FAIL $@: CHANNELS=$* elaborated"; exit 1; \
	    elif grep -q "unknown module 'usher_illegal_CHANNELS'" $(ELAB_BUILD)/$@.log; then \
	      echo "PASS $@: CHANNELS=$* stopped elaboration on usher_illegal_CHANNELS"; \
	    else echo "FAIL $@: CHANNELS=$* failed without usher_illegal_CHANNELS;" \
	      "see $(ELAB_BUILD)/$@.log"; exit 1; fi

$(MOD_ELAB_ILLEGAL): elab-mod-illegal-%:
	@mkdir -p $(ELAB_BUILD)
	@setting=$(subst -,=,$*); name=$(firstword $(subst -, ,$*)); \
	    cd $(ROOT) && if TMPDIR=/tmp $(YOSYS) -q -l $(ELAB_BUILD)/$@.log \
	    -p "read_slang -f $(USHER_MOD_FILES) --top $(USHER_MOD_TOP) -G $$setting" > /dev/null 2>&1; then \
	      echo "FAIL $@: $$setting elaborated"; exit 1; \
	    elif grep -q "unknown module 'usher_mod_illegal_$$name'" $(ELAB_BUILD)/$@.log; then \
	      echo "PASS $@: $$setting stopped elaboration on usher_mod_illegal_$$name"; \
	    else echo "FAIL $@: $$setting failed without usher_mod_illegal_$$name;" \
	      "see $(ELAB_BUILD)/$@.log"; exit 1; fi

# ---------------------------------------------------------------------------------------
# test: every registered test from fresh status files, in parallel, then the summary.
# make test TESTS="a b" runs only the named tests (the command line overrides TESTS +=).
# ---------------------------------------------------------------------------------------
STATUS_FILES = $(addprefix $(RESULTS)/,$(addsuffix .status,$(sort $(TESTS))))

.PHONY: test test-status
test:
	@rm -f $(STATUS_FILES) $(STATUS_FILES:.status=.log) $(RESULTS)/figures.txt
	@mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) -f $(ROOT)/Makefile test-status \
	    || echo "note: some test builds failed; the summary lists their tests"
	@bash $(ROOT)/tests/summary.sh $(RESULTS) $(ROOT)/tests/known_failures.txt $(sort $(TESTS))

test-status: $(STATUS_FILES)

# ---------------------------------------------------------------------------------------
.PHONY: clean
clean:
	rm -rf $(BUILD)
