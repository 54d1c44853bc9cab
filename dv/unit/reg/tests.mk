# hk_reg unit tests, TX4 and OSC1 builds
REG_SRC := rtl/hk_reg.v rtl/hk_reg_cnt.v rtl/hk_reg_bank.v \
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
