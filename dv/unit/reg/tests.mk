# hk_reg unit tests, TX4, OSC1 and TX4D builds
REG_SRC := rtl/hk_copy_reg.v rtl/hk_reg.v rtl/hk_reg_cnt.v rtl/hk_reg_bank.v rtl/hk_reg_band.v \
           dv/checkers/hk_reg_sva.sv dv/checkers/hk_reg_bind.sv dv/unit/reg/tb_hk_reg.sv

define REG_TEST
TESTS += reg_$(1)
reg_$(1)_TOP  := tb_hk_reg
reg_$(1)_SRC  := $$(REG_SRC)
reg_$(1)_ARGS := +test=$(1) +seed=$(2)
endef

$(eval $(call REG_TEST,access,11))
$(eval $(call REG_TEST,refused,12))
$(eval $(call REG_TEST,irq,13))
$(eval $(call REG_TEST,counters,14))
$(eval $(call REG_TEST,bank,15))
$(eval $(call REG_TEST,push,16))
$(eval $(call REG_TEST,reset,17))
$(eval $(call REG_TEST,random,18))
$(eval $(call REG_TEST,band,19))
$(eval $(call REG_TEST,dual,20))

define REG_OSC1_TEST
TESTS += reg_osc1_$(1)
reg_osc1_$(1)_TOP    := tb_hk_reg
reg_osc1_$(1)_SRC    := $$(REG_SRC)
reg_osc1_$(1)_ARGS   := +test=$(1) +seed=$(2)
reg_osc1_$(1)_VFLAGS := -GBUILD_TYPE=1
endef

$(eval $(call REG_OSC1_TEST,access,61))
$(eval $(call REG_OSC1_TEST,refused,62))
$(eval $(call REG_OSC1_TEST,irq,63))
$(eval $(call REG_OSC1_TEST,counters,64))
$(eval $(call REG_OSC1_TEST,bank,65))
$(eval $(call REG_OSC1_TEST,push,66))
$(eval $(call REG_OSC1_TEST,reset,67))
$(eval $(call REG_OSC1_TEST,random,68))
$(eval $(call REG_OSC1_TEST,osc,69))
$(eval $(call REG_OSC1_TEST,band,70))
$(eval $(call REG_OSC1_TEST,dual,71))

define REG_TX4D_TEST
TESTS += reg_tx4d_$(1)
reg_tx4d_$(1)_TOP    := tb_hk_reg
reg_tx4d_$(1)_SRC    := $$(REG_SRC)
reg_tx4d_$(1)_ARGS   := +test=$(1) +seed=$(2)
reg_tx4d_$(1)_VFLAGS := -GBUILD_TYPE=2
endef

$(eval $(call REG_TX4D_TEST,access,81))
$(eval $(call REG_TX4D_TEST,refused,82))
$(eval $(call REG_TX4D_TEST,irq,83))
$(eval $(call REG_TX4D_TEST,counters,84))
$(eval $(call REG_TX4D_TEST,bank,85))
$(eval $(call REG_TX4D_TEST,push,86))
$(eval $(call REG_TX4D_TEST,reset,87))
$(eval $(call REG_TX4D_TEST,random,88))
$(eval $(call REG_TX4D_TEST,band,89))
$(eval $(call REG_TX4D_TEST,dual,90))

# Smoke test of the whole OSC1 top, with every bound checker
OSC1_SMOKE_RTL := $(shell test -f $(OSC1_F) && sed -e 's://.*::' -e 's:#.*::' $(OSC1_F) | grep .)
OSC1_SMOKE_SRC := $(OSC1_SMOKE_RTL) $(wildcard dv/checkers/hk_*_sva.sv) \
                  $(wildcard dv/checkers/hk_*_bind.sv) dv/unit/reg/tb_hk_osc1_smoke.sv

TESTS += reg_osc1_top
reg_osc1_top_TOP    := tb_hk_osc1_smoke
reg_osc1_top_SRC    := $(OSC1_SMOKE_SRC)
reg_osc1_top_VFLAGS := -Wno-TIMESCALEMOD --build-jobs 2 --output-split 5000 \
                       --output-split-cfuncs 200 -MAKEFLAGS OPT_FAST=-O0
