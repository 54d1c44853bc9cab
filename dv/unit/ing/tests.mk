# Ingress unit tests
ING_SRC := rtl/hk_copy_reg.v rtl/hk_ram_1r1w.v rtl/hk_ing.v dv/checkers/hk_ing_sva.sv dv/checkers/hk_ing_bind.sv \
           dv/unit/ing/tb_hk_ing.sv

# $(1) test name, $(2) scenario, $(3) seed
define ING_TEST
TESTS += $(1)
$(1)_TOP  := tb_hk_ing
$(1)_SRC  := $(ING_SRC)
$(1)_ARGS := +test=$(2) +seed=$(3)
endef

$(eval $(call ING_TEST,ing_rate,rate,11))
$(eval $(call ING_TEST,ing_full_rate,full_rate,12))
$(eval $(call ING_TEST,ing_fill,fill,13))
$(eval $(call ING_TEST,ing_horizon,horizon,14))
$(eval $(call ING_TEST,ing_misaligned,misaligned,15))
$(eval $(call ING_TEST,ing_overlap,overlap,16))
$(eval $(call ING_TEST,ing_late,late,17))
$(eval $(call ING_TEST,ing_underflow,underflow,18))
$(eval $(call ING_TEST,ing_late_last,late_last,23))
$(eval $(call ING_TEST,ing_flush,flush,19))
$(eval $(call ING_TEST,ing_flush_heads,flush_heads,24))
$(eval $(call ING_TEST,ing_load_underflow,load_underflow,30))
$(eval $(call ING_TEST,ing_load_underflow_stall,load_underflow_stall,31))
$(eval $(call ING_TEST,ing_load_twice,load_twice,32))
$(eval $(call ING_TEST,ing_reset,reset,20))
$(eval $(call ING_TEST,ing_reset_beats,reset_beats,29))
$(eval $(call ING_TEST,ing_random_a,random,21))
$(eval $(call ING_TEST,ing_random_b,random,22))

# The same rules with the timebase started just before the wrap, so slots,
# the horizon and the late rule cross 2^64 during the test
define ING_WRAP_TEST
TESTS += $(1)
$(1)_TOP  := tb_hk_ing
$(1)_SRC  := $(ING_SRC)
$(1)_ARGS := +test=$(2) +seed=$(3) +origin=$(4)
endef

$(eval $(call ING_WRAP_TEST,ing_horizon_wrap,horizon,24,ffffffffffe00000))
$(eval $(call ING_WRAP_TEST,ing_overlap_wrap,overlap,25,fffffffffffff000))
$(eval $(call ING_WRAP_TEST,ing_late_wrap,late,26,fffffffffffff000))
$(eval $(call ING_WRAP_TEST,ing_late_last_wrap,late_last,27,ffffffffffffff00))
$(eval $(call ING_WRAP_TEST,ing_random_wrap,random,28,ffffffffffffc180))
