# hk_out unit tests
OUT_SRC := rtl/hk_copy_reg.v rtl/hk_out.v dv/checkers/hk_out_sva.sv dv/checkers/hk_out_bind.sv \
           dv/unit/out/tb_hk_out.sv

define OUT_TEST
TESTS += out_$(1)
out_$(1)_TOP  := tb_hk_out
out_$(1)_SRC  := $$(OUT_SRC)
out_$(1)_ARGS := +test=$(1) +seed=$(2)
endef

# One lane, as in OSC1
define OUT_P1_TEST
TESTS += out_$(1)_p1
out_$(1)_p1_TOP    := tb_hk_out
out_$(1)_p1_SRC    := $$(OUT_SRC)
out_$(1)_p1_VFLAGS := -GLANES=1
out_$(1)_p1_ARGS   := +test=$(1) +seed=$(2)
endef

$(eval $(call OUT_TEST,mute,21))
$(eval $(call OUT_TEST,pattern,22))
$(eval $(call OUT_TEST,marker,23))
$(eval $(call OUT_TEST,restart,24))
$(eval $(call OUT_TEST,reset,25))
$(eval $(call OUT_TEST,random,26))

$(eval $(call OUT_P1_TEST,mute,31))
$(eval $(call OUT_P1_TEST,pattern,32))
$(eval $(call OUT_P1_TEST,marker,33))
$(eval $(call OUT_P1_TEST,restart,34))
$(eval $(call OUT_P1_TEST,reset,35))
$(eval $(call OUT_P1_TEST,random,36))
