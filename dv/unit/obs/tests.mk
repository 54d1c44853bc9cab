# hk_obs unit tests
OBS_RTL_SRC := rtl/hk_copy_reg.v $(sort $(wildcard rtl/hk_obs*.v))
OBS_SRC     := $(OBS_RTL_SRC) $(sort $(wildcard dv/checkers/hk_obs*_sva.sv)) $(wildcard dv/checkers/hk_obs*_bind.sv) \
               dv/unit/obs/tb_hk_obs.sv
OBS_GEN     := $(PYTHON) $(CURDIR)/dv/unit/obs/gen_obs_vectors.py

# name, case, seed, cycles, lanes
define OBS_TEST
TESTS += obs_$(1)
obs_$(1)_TOP    := tb_hk_obs
obs_$(1)_SRC    := $$(OBS_SRC)
obs_$(1)_VFLAGS := -GLanes=$(5) --build-jobs 2
obs_$(1)_ARGS   := +vectors=vectors.txt
obs_$(1)_PRE    := $$(OBS_GEN) --case $(2) --seed $(3) --cycles $(4) --lanes $(5)
endef

$(eval $(call OBS_TEST,ratios,ratios,1,40000,4))
$(eval $(call OBS_TEST,restart,restart,2,40000,4))
$(eval $(call OBS_TEST,reset,reset,3,40000,4))
$(eval $(call OBS_TEST,long,long,4,0,4))
$(eval $(call OBS_TEST,random_1,random,11,60000,4))
$(eval $(call OBS_TEST,random_2,random,12,60000,4))
$(eval $(call OBS_TEST,lanes1,random,13,60000,1))
$(eval $(call OBS_TEST,lanes2,random,14,40000,2))
$(eval $(call OBS_TEST,load_start,load_start,15,40000,4))
$(eval $(call OBS_TEST,setup,setup,16,40000,4))
$(eval $(call OBS_TEST,last_sample,last_sample,17,0,4))
$(eval $(call OBS_TEST,ratio_drop,ratio_drop,18,80000,4))

PY_TESTS += py:dv/model/tests/test_obs.py
PY_TESTS += py:dv/unit/obs/test_obs_fft.py
