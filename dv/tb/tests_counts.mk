# Load count and preparation status tests of TX4, TX4D and OSC1
COUNT_CASES      := $(CURDIR)/dv/tests/cases/tx4_count_scenarios.py
OSC1_COUNT_CASES := $(CURDIR)/dv/tests/cases/osc1_count_scenarios.py

# The STATUS runs are checked only by a testbench that takes +prep_runs, so a
# test with runs fails before it runs on an image without it.
prep_runs_hook = grep -aq 'prep_runs=%s' $(1) \
  || { echo "$(1) has no +prep_runs plusarg, so the STATUS runs cannot be checked"; exit 1; }

# Arguments: test, seed, build (TX4 or TX4D), and anything for a test with STATUS runs
define COUNT_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_tx4
$(1)_SRC    := $$($(3)_TB_SRC)
$(1)_PRE     = $$(call tx4_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP),1) \
               $(if $(4),&& $$(call prep_runs_hook,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP))) \
               && $$(PYTHON) $$(COUNT_CASES) $(1) --seed $(2)
$(1)_CASES  := $$(COUNT_CASES)
$(1)_SEED   := $(2)
$(1)_PREP_RUNS := $(if $(4),prep_runs.txt)
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt $(if $(4),+prep_runs=prep_runs.txt)
$(1)_VFLAGS := $$($(3)_VFLAGS)
endef

$(eval $(call COUNT_TEST,tx4_load_ingress,61,TX4,))
$(eval $(call COUNT_TEST,tx4d_load_ingress,62,TX4D,))
$(eval $(call COUNT_TEST,tx4_prep_status,63,TX4,runs))
$(eval $(call COUNT_TEST,tx4d_prep_status,64,TX4D,runs))

# Preparation status of OSC1
define OSC1_COUNT_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_osc1
$(1)_SRC    := $$(OSC1_TB_SRC)
$(1)_PRE     = $$(call osc1_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP)) \
               && $$(call prep_runs_hook,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP)) \
               && $$(PYTHON) $$(OSC1_COUNT_CASES) $(1) --seed $(2)
$(1)_CASES  := $$(OSC1_COUNT_CASES)
$(1)_SEED   := $(2)
$(1)_PREP_RUNS := prep_runs.txt
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt +dump=lanes.txt +prep_runs=prep_runs.txt
$(1)_VFLAGS := $$(OSC1_VFLAGS)
endef

$(eval $(call OSC1_COUNT_TEST,osc1_prep_status,141))
