# hk_osc1 top-level tests
OSC1_RTL_SRC := $(shell test -f $(OSC1_F) && sed -e 's://.*::' -e 's:#.*::' $(OSC1_F) | grep -v '^[[:space:]]*[-+]' | grep .)
OSC1_MODULES := $(basename $(notdir $(OSC1_RTL_SRC)))
OSC1_CHECKERS := $(foreach m,$(OSC1_MODULES),$(wildcard dv/checkers/$(m)_sva.sv dv/checkers/$(m)_bind.sv)) \
                 dv/checkers/hk_restart_sva.sv
OSC1_TB_SRC := dv/tb/hk_tb_if.sv dv/tb/hk_tb_pkg.sv $(OSC1_RTL_SRC) $(OSC1_CHECKERS) dv/tb/tb_hk_osc1.sv
OSC1_CASES := $(CURDIR)/dv/tests/cases/osc1_scenarios.py

# Compiled at -O0 in small files, as the TX4 top, because of the loop filter
OSC1_VFLAGS := -Wno-TIMESCALEMOD --build-jobs 2 --output-groups 0 --output-split 5000 \
               --output-split-cfuncs 200 -MAKEFLAGS OPT_FAST=-O0

# The image must hold the range assertions of hk_lf, which Verilator would
# drop silently without --assert, so the test fails before it runs otherwise.
OSC1_SVA := u_lf.u_sva.a_state_range u_lf.u_sva.a_base_range
osc1_sva_check = for name in $(OSC1_SVA); do \
  grep -aqE "u_dut\.([A-Za-z0-9_]+\.)*$$name" $(1) \
  || { echo "$$name missing from $(1)"; exit 1; }; done

define OSC1_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_osc1
$(1)_SRC    := $$(OSC1_TB_SRC)
$(1)_PRE     = $$(call osc1_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP)) \
               && $$(PYTHON) $$(OSC1_CASES) $(1) --seed $(2)
$(1)_CASES  := $$(OSC1_CASES)
$(1)_SEED   := $(2)
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt +dump=lanes.txt $(3)
$(1)_VFLAGS := $$(OSC1_VFLAGS)
endef

$(eval $(call OSC1_TEST,osc1_tones_n1,101,))
$(eval $(call OSC1_TEST,osc1_tones_n2,102,))
$(eval $(call OSC1_TEST,osc1_tones_n3,103,))
$(eval $(call OSC1_TEST,osc1_start_slots,104,))
$(eval $(call OSC1_TEST,osc1_cmd_checks,105,))
$(eval $(call OSC1_TEST,osc1_sync_pending,106,))
$(eval $(call OSC1_TEST,osc1_overload,107,))
$(eval $(call OSC1_TEST,osc1_overload_swap,108,))
$(eval $(call OSC1_TEST,osc1_swap,109,))
$(eval $(call OSC1_TEST,osc1_stop_idle,110,))
$(eval $(call OSC1_TEST,osc1_slots_write,111,))
$(eval $(call OSC1_TEST,osc1_reset,112,))
$(eval $(call OSC1_TEST,osc1_apb_regs,113,))
$(eval $(call OSC1_TEST,osc1_random_1,114,))
$(eval $(call OSC1_TEST,osc1_random_2,115,))
$(eval $(call OSC1_TEST,osc1_bank_refuse,116,))
$(eval $(call OSC1_TEST,osc1_sync_repeat,117,))
$(eval $(call OSC1_TEST,osc1_k0,117,))
$(eval $(call OSC1_TEST,osc1_sync_rearm,118,))
$(eval $(call OSC1_TEST,osc1_sync_arm_write,119,))
$(eval $(call OSC1_TEST,osc1_cmd_flush,120,))

PY_TESTS += py:dv/model/tests/test_osc1top.py

# OSC1 measurements: slot tones and their images, multitone SNR and noise, and
# the observation path. osc1_measure.py writes the scenario and checks the
# figures of the model's bitstream before the run, and the testbench runs
# check.sh on its dump after it.
OSC1_MEASURE := $(CURDIR)/dv/tests/cases/osc1_measure.py

# Without a +check plusarg the testbench would pass on the bits alone and the
# figures of the DUT would never be measured, so the test fails before the run.
osc1_check_hook = grep -aq 'check=%s' $(1) \
  || { echo "tb_hk_osc1 has no +check plusarg, so the DUT's figures cannot be measured"; exit 1; }

define OSC1_MEASURE_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_osc1
$(1)_SRC    := $$(OSC1_TB_SRC)
$(1)_PRE     = $$(call osc1_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP)) \
               && $$(call osc1_check_hook,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP)) \
               && $$(PYTHON) $$(OSC1_MEASURE) make $(1) --seed $(2)
$(1)_CASES  := $$(OSC1_MEASURE) make
$(1)_SEED   := $(2)
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt +dump=lanes.txt +check=./check.sh
$(1)_VFLAGS := $$(OSC1_VFLAGS)
endef

$(eval $(call OSC1_MEASURE_TEST,osc1_tone_measure_n1,131))
$(eval $(call OSC1_MEASURE_TEST,osc1_tone_measure_n2,132))
$(eval $(call OSC1_MEASURE_TEST,osc1_tone_measure_n3,133))
$(eval $(call OSC1_MEASURE_TEST,osc1_multitone,134))
$(eval $(call OSC1_MEASURE_TEST,osc1_obs_tone,135))
$(eval $(call OSC1_MEASURE_TEST,osc1_overload_tone,136))

PY_TESTS += py:dv/model/tests/test_osc1_measure.py

# Slot sets, tone figures and word maxima of the one-lane machine in the model,
# report in build/loop/osc3_study.rst
.PHONY: osc3-study
osc3-study:
	$(PYTHON) dv/model/osc3_study.py --processes 4 --out $(BUILD)/loop/osc3_study.rst

# Oscillator commands on overload restart samples, scenarios in osc1_meet_scenarios.py
OSC1_MEET_CASES := $(CURDIR)/dv/tests/cases/osc1_meet_scenarios.py

define OSC1_MEET_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_osc1
$(1)_SRC    := $$(OSC1_TB_SRC)
$(1)_PRE     = $$(call osc1_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP)) \
               && $$(PYTHON) $$(OSC1_MEET_CASES) $(1) --seed $(2)
$(1)_CASES  := $$(OSC1_MEET_CASES)
$(1)_SEED   := $(2)
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt +dump=lanes.txt
$(1)_VFLAGS := $$(OSC1_VFLAGS)
endef

$(eval $(call OSC1_MEET_TEST,osc1_start_restart,137))
