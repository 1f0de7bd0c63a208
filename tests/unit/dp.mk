# Datapath unit tests: usher_dco, usher_mixer, usher_bit_nco, usher_integrator, usher_agc,
# usher_fll, usher_carrier_lock, usher_costas_loop, usher_bit_sync and usher_timing_lock.
# Vectors come from the receiver model (the DCO table also from floating point; the timing
# lock detector and gear from the specification's equations, written out in its generator)
# on the named seeds of tests/cases/dp_seeds.txt; each testbench runs in Verilator (random
# initial state, assertions on) and in Icarus, and in Verilator once more per parameter variant.

DP_BUILD := $(BUILD)/unit_dp
DP_SOURCE := $(ROOT)/tests/unit
DP_SEED_FILE := $(ROOT)/tests/cases/dp_seeds.txt
DP_GENERATOR_INPUTS := $(ROOT)/tests/model/usher_model.py $(DP_SEED_FILE) $(UNIT_VECTORS_PY)
DP_VERILATOR_SEED := $(shell awk '$$1 == "verilator-initial" { print $$2 }' $(DP_SEED_FILE))
DP_STATUS :=

# dp_verilator_test(UNIT, VARIANT, PARAMETERS): Verilator test unit_UNIT or unit_UNIT_VARIANT;
# PARAMETERS (NAME=value ...) go to the generator and to the testbench.
define dp_verilator_test
dp_$(1)_$(2)_dir := $(DP_BUILD)/$(1)/$(2)
dp_$(1)_$(2)_test := unit_$(1)$(if $(filter default,$(2)),,_$(2))

$$(dp_$(1)_$(2)_dir)/vectors.txt: $(DP_SOURCE)/$(1)/gen_$(1).py $(DP_GENERATOR_INPUTS)
	@mkdir -p $$(@D)
	$(PYTHON) $$< $$@ $(3)

$$(dp_$(1)_$(2)_dir)/obj/Vtb_$(1): $(DP_SOURCE)/$(1)/tb_$(1).sv $(filter %/usher_$(1).v,$(RTL_SOURCES)) \
    $(wildcard $(RTL_INCDIR)/*.vh) $(UNIT_COMMON_SOURCES) $(UNIT_COMMON_INCLUDES)
	@rm -rf $$(@D) && mkdir -p $$(@D)
	$(VERILATOR) $(VERILATOR_TB_FLAGS) -I$(RTL_INCDIR) -I$(UNIT_COMMON_DIR) --top-module tb_$(1) $(addprefix -G,$(3)) \
	    -Mdir $$(@D) -o Vtb_$(1) $$(filter %.sv %.v,$$^) > $$(@D)/verilator.log 2>&1 || \
	    { cat $$(@D)/verilator.log; exit 1; }

TESTS += $$(dp_$(1)_$(2)_test)
DP_STATUS += $(RESULTS)/$$(dp_$(1)_$(2)_test).status
$(RESULTS)/$$(dp_$(1)_$(2)_test).status: $$(dp_$(1)_$(2)_dir)/obj/Vtb_$(1) $$(dp_$(1)_$(2)_dir)/vectors.txt
	@$(RUN_TEST) $$(dp_$(1)_$(2)_test) $$< +vectors=$$(word 2,$$^) +verilator+rand+reset+2 \
	    +verilator+seed+$(DP_VERILATOR_SEED)
endef

# dp_icarus_test(UNIT): Icarus test unit_UNIT_icarus on the default parameters' vectors.
define dp_icarus_test
$(DP_BUILD)/$(1)/default/tb_$(1).vvp: $(DP_SOURCE)/$(1)/tb_$(1).sv $(filter %/usher_$(1).v,$(RTL_SOURCES)) \
    $(wildcard $(RTL_INCDIR)/*.vh) $(UNIT_COMMON_SOURCES) $(UNIT_COMMON_INCLUDES)
	@mkdir -p $$(@D)
	$(IVERILOG) -I$(RTL_INCDIR) -I$(UNIT_COMMON_DIR) -s tb_$(1) -o $$@ $$(filter %.sv %.v,$$^)

TESTS += unit_$(1)_icarus
DP_STATUS += $(RESULTS)/unit_$(1)_icarus.status
$(RESULTS)/unit_$(1)_icarus.status: $(DP_BUILD)/$(1)/default/tb_$(1).vvp $(DP_BUILD)/$(1)/default/vectors.txt
	@$(RUN_TEST) unit_$(1)_icarus $(VVP) -n $$< +vectors=$$(word 2,$$^)
endef

DP_UNITS := dco mixer bit_nco integrator agc fll carrier_lock costas_loop bit_sync timing_lock
$(foreach unit,$(DP_UNITS),$(eval $(call dp_verilator_test,$(unit),default,)))
$(foreach unit,$(DP_UNITS),$(eval $(call dp_icarus_test,$(unit))))

# Parameter variants inside the specification's legal ranges; CARRIER_INC = round(0.2 * 2^PHASE_W).
$(eval $(call dp_verilator_test,dco,tw8_pw20,DCO_TABLE_W=8 PHASE_W=20 CARRIER_INC=209715))
$(eval $(call dp_verilator_test,dco,tw12_pw28,DCO_TABLE_W=12 PHASE_W=28 CARRIER_INC=53687091))
$(eval $(call dp_verilator_test,mixer,smp16,SMP_W=16))
# Below SMP_W = 12 the one-LSB limit of the mixer acts (x = -2^(SMP_W-1), |dco| near 2047)
$(eval $(call dp_verilator_test,mixer,smp8,SMP_W=8))
$(eval $(call dp_verilator_test,mixer,smp11,SMP_W=11))
$(eval $(call dp_verilator_test,bit_nco,pw20,PHASE_W=20))
$(eval $(call dp_verilator_test,bit_nco,pw28,PHASE_W=28))
$(eval $(call dp_verilator_test,integrator,smp16,SMP_W=16))
$(eval $(call dp_verilator_test,agc,smp8_pw20,SMP_W=8 PHASE_W=20))
$(eval $(call dp_verilator_test,agc,smp16_pw28,SMP_W=16 PHASE_W=28))
$(eval $(call dp_verilator_test,costas_loop,pw20,PHASE_W=20))
$(eval $(call dp_verilator_test,costas_loop,pw28,PHASE_W=28))
$(eval $(call dp_verilator_test,bit_sync,pw20_smp16,PHASE_W=20 SMP_W=16))
$(eval $(call dp_verilator_test,bit_sync,pw28,PHASE_W=28))

# All datapath unit tests alone, rerun from scratch, with their verdicts.
.PHONY: unit_dp
unit_dp:
	@rm -f $(DP_STATUS)
	@$(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) $(DP_STATUS) || true
	@failed=0; for status in $(DP_STATUS); do \
	    verdict=$$(cat $$status 2>/dev/null || echo "FAIL no status"); \
	    echo "$$(basename $$status .status): $$verdict"; \
	    case $$verdict in PASS*) ;; *) failed=1 ;; esac; \
	done; exit $$failed
