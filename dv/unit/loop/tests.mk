# Loop unit tests (hk_loop against the bit-exact model)
LOOPTB_SRC := $(sort $(wildcard rtl/hk_copy_reg.v rtl/hk_copy_en.v rtl/hk_loop.v rtl/hk_lf.v rtl/hk_lf_*.v rtl/hk_qz.v rtl/hk_qz_*.v rtl/hk_stab.v)) \
            $(wildcard dv/checkers/hk_lf_sva.sv dv/checkers/hk_lf_bind.sv dv/checkers/hk_restart_sva.sv \
                       dv/checkers/hk_lf_core_sva.sv dv/checkers/hk_lf_core_bind.sv \
                       dv/checkers/hk_qz_sva.sv dv/checkers/hk_qz_bind.sv \
                       dv/checkers/hk_stab_sva.sv dv/checkers/hk_stab_bind.sv) \
            dv/unit/loop/tb_hk_loop.sv

# The generated code of hk_lf is large. We split it into eight files and
# compile at -O1, which builds in about two minutes and still simulates
# thousands of cycles per second (-Os takes over ten minutes, -O0 runs slowly).
LOOPTB_VFLAGS := --build-jobs 2 --output-groups 8 --output-split 20000 \
                 --output-split-cfuncs 500 \
                 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

LOOPTB_COMMA := ,

# The model writes stim.hex, expect.hex, banks.hex and params.hex into the build folder
define LOOPTB_TEST
TESTS += loop_$(1)
loop_$(1)_TOP  := tb_hk_loop
loop_$(1)_SRC  := $(LOOPTB_SRC)
loop_$(1)_ARGS := +test=$(2) +seed=$(3)
loop_$(1)_VFLAGS := $(LOOPTB_VFLAGS)
loop_$(1)_PRE  := $(PYTHON) $(CURDIR)/dv/unit/loop/gen_loop_case.py --test $(2) --seed $(3) --out .
endef

# One build serves several plans, which run one after another with a reset
# between them
$(eval $(call LOOPTB_TEST,basic,zero$(LOOPTB_COMMA)prep$(LOOPTB_COMMA)dither$(LOOPTB_COMMA)load$(LOOPTB_COMMA)load_edge$(LOOPTB_COMMA)load_swap_edge,1))
$(eval $(call LOOPTB_TEST,swap_lanes,swap_lanes,1))
$(eval $(call LOOPTB_TEST,random_1,random_banks:4$(LOOPTB_COMMA)random_banks:4,1))
$(eval $(call LOOPTB_TEST,random_2,random_banks:4$(LOOPTB_COMMA)edge_banks,2))
$(eval $(call LOOPTB_TEST,overload,overload$(LOOPTB_COMMA)overload_swap,1))
$(eval $(call LOOPTB_TEST,full_scale,full_scale,1))
$(eval $(call LOOPTB_TEST,recovery,recovery,1))

# Dual-band banks: the designed ones of the bank files, random ones with both bands in
# use, and one whose second center is set but unused
$(eval $(call LOOPTB_TEST,dual,dual_banks:3,1))

# A reduced loop: the same testbench and model with fewer resonators. Its
# random banks are those of order 2 * RES and below, and higher_banks runs
# larger ones on their first resonators.
define LOOPTB_RES_TEST
TESTS += loop_$(1)
loop_$(1)_TOP  := tb_hk_loop
loop_$(1)_SRC  := $(LOOPTB_SRC)
loop_$(1)_ARGS := +test=$(2) +seed=$(3)
loop_$(1)_VFLAGS := $(LOOPTB_VFLAGS) -GRES=$(4)
loop_$(1)_PRE  := $(PYTHON) $(CURDIR)/dv/unit/loop/gen_loop_case.py --test $(2) --seed $(3) --res $(4) \
                  --out .
endef

$(eval $(call LOOPTB_RES_TEST,res1,random_banks:2$(LOOPTB_COMMA)higher_banks$(LOOPTB_COMMA)overload,1,1))

# Twelve bank test points of the float loop, table in build/loop/snr_points.rst
.PHONY: loop-snr
loop-snr:
	$(PYTHON) dv/model/snr_points.py --out $(BUILD)/loop/snr_points.rst

# Support and bit-exact SNR of the three-block machine in the model, report in
# build/loop/loop3_study.rst
.PHONY: loop3-study
loop3-study:
	$(PYTHON) dv/model/loop3_study.py --processes 4 --out $(BUILD)/loop/loop3_study.rst
