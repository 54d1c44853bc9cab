# OSC1 reference model tests and the hk_osc unit tests
PY_TESTS += py:dv/model/tests/test_osc.py py:dv/unit/osc/test_osc_exact_tones.py \
            py:dv/unit/osc/test_osc_tone_sweep.py py:dv/unit/osc/test_osc_amplitude_rule.py \
            py:dv/unit/osc/test_osc_lossless.py py:dv/unit/osc/test_osc_stopped_slot.py

OSC_SRC := $(sort $(wildcard rtl/hk_copy_reg.v rtl/hk_osc.v rtl/hk_osc_*.v)) \
           dv/checkers/hk_osc_sva.sv dv/checkers/hk_osc_bind.sv dv/unit/osc/tb_hk_osc.sv

define OSC_TEST
TESTS += osc_$(1)
osc_$(1)_TOP  := tb_hk_osc
osc_$(1)_SRC  := $$(OSC_SRC)
osc_$(1)_ARGS := +test=$(1) +seed=$(2)
endef

$(eval $(call OSC_TEST,basic,41))
$(eval $(call OSC_TEST,slots,42))
$(eval $(call OSC_TEST,sync,43))
$(eval $(call OSC_TEST,reset,44))
$(eval $(call OSC_TEST,random,45))
$(eval $(call OSC_TEST,wrap,46))
$(eval $(call OSC_TEST,push_load,47))
$(eval $(call OSC_TEST,slots_load,48))
