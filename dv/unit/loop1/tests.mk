# One-lane slot loop: hk_loop with LANES = 1 against the OSC1 model
LOOP1_RTL := rtl/hk_copy_reg.v rtl/hk_copy_en.v rtl/hk_loop.v rtl/hk_lf.v $(sort $(wildcard rtl/hk_lf_slot*.v)) rtl/hk_lf_csa.v \
             rtl/hk_lf_seg.v rtl/hk_lf_xterm.v rtl/hk_lf_xselect.v rtl/hk_lf_xproduct.v rtl/hk_lf_xsum.v \
             rtl/hk_lf_xout.v rtl/hk_lf_core.v rtl/hk_lf_late.v rtl/hk_lf_cpa.v rtl/hk_lf_tree.v \
             rtl/hk_lf_prod.v rtl/hk_qz.v rtl/hk_qz_sign.v rtl/hk_qz_dither.v rtl/hk_stab.v
LOOP1_SVA := $(wildcard dv/checkers/hk_lf_slot_sva.sv dv/checkers/hk_lf_slot_bind.sv \
                        dv/checkers/hk_qz_sva.sv dv/checkers/hk_qz_bind.sv \
                        dv/checkers/hk_stab_sva.sv dv/checkers/hk_stab_bind.sv \
                        dv/checkers/hk_lf_sva.sv dv/checkers/hk_lf_bind.sv \
                        dv/checkers/hk_restart_sva.sv)
LOOP1_SRC := $(LOOP1_RTL) dv/unit/lf_core/hk_lf_cset_stub.sv $(LOOP1_SVA) dv/unit/loop1/tb_hk_loop1.sv

# The trees make large C++ files, so the build is split and lightly optimized
LOOP1_VFLAGS := --build-jobs 2 --output-groups 8 --output-split 20000 --output-split-cfuncs 500 \
                -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

define LOOP1_TEST
TESTS += loop1_$(1)
loop1_$(1)_TOP    := tb_hk_loop1
loop1_$(1)_SRC    := $$(LOOP1_SRC)
loop1_$(1)_VFLAGS := $$(LOOP1_VFLAGS)
loop1_$(1)_PRE    := $$(PYTHON) $$(CURDIR)/dv/unit/loop1/gen_loop1_case.py --test $(2) --seed $(3) --out .
endef

$(eval $(call LOOP1_TEST,n1,n1,1))
$(eval $(call LOOP1_TEST,n2,n2,1))
$(eval $(call LOOP1_TEST,n3,n3,1))
$(eval $(call LOOP1_TEST,overload,overload,1))
$(eval $(call LOOP1_TEST,swap,swap,1))
$(eval $(call LOOP1_TEST,load,load,1))
$(eval $(call LOOP1_TEST,idle,idle,1))
$(eval $(call LOOP1_TEST,mixed,mixed,1))
$(eval $(call LOOP1_TEST,random_1,random,11))
$(eval $(call LOOP1_TEST,random_2,random,12))
$(eval $(call LOOP1_TEST,random_3,random,13))
$(eval $(call LOOP1_TEST,random_4,random,14))
$(eval $(call LOOP1_TEST,random_5,random,15))
$(eval $(call LOOP1_TEST,random_6,random,16))

# Random runs that start with two or three slots, so that restarts pend for other slots
$(eval $(call LOOP1_TEST,random_slots_1,random_slots,21))
$(eval $(call LOOP1_TEST,random_slots_2,random_slots,22))

# Bank set 1 prepared by hk_lf_cset and its expansion engine from the bank image and slot words
LOOP1_PREP_SRC := $(filter-out dv/unit/lf_core/hk_lf_cset_stub.sv,$(LOOP1_SRC)) rtl/hk_lf_cset.v \
                  rtl/hk_lf_cset_bank.v rtl/hk_lf_cset_ctl.v rtl/hk_lf_cset_slot.v \
                  $(sort $(wildcard rtl/hk_lf_eng*.v))

define LOOP1_PREP_TEST
TESTS += loop1_$(1)
loop1_$(1)_TOP    := tb_hk_loop1
loop1_$(1)_SRC    := $$(LOOP1_PREP_SRC)
loop1_$(1)_VFLAGS := $$(LOOP1_VFLAGS) +define+LOOP1_REAL_CSET
loop1_$(1)_PRE    := $$(PYTHON) $$(CURDIR)/dv/unit/loop1/gen_loop1_case.py --test $(2) --seed $(3) \
                     --prep --out .
endef

$(eval $(call LOOP1_PREP_TEST,prep_n1,n1,1))
$(eval $(call LOOP1_PREP_TEST,prep_n3,n3,1))

# The slot loop built with one resonator, prepared by the real constant sets.
# Its banks run on their first resonator, in the model as in the RTL.
TESTS += loop1_res1
loop1_res1_TOP    := tb_hk_loop1
loop1_res1_SRC    := $(LOOP1_PREP_SRC)
loop1_res1_VFLAGS := $(LOOP1_VFLAGS) +define+LOOP1_REAL_CSET -GRES=1
loop1_res1_PRE    := $(PYTHON) $(CURDIR)/dv/unit/loop1/gen_loop1_case.py --test n3 --seed 1 --prep --res 1 \
                     --out .
