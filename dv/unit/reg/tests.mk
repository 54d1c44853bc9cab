# hk_reg unit tests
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
