# Loop core unit tests: hk_lf and hk_stab against the loop model
LF_CORE_RTL := rtl/hk_copy_reg.v rtl/hk_copy_en.v rtl/hk_lf.v rtl/hk_lf_seg.v rtl/hk_lf_xterm.v rtl/hk_lf_xselect.v \
               rtl/hk_lf_xproduct.v rtl/hk_lf_xsum.v rtl/hk_lf_xout.v rtl/hk_lf_core.v rtl/hk_lf_late.v \
               rtl/hk_lf_cpa.v rtl/hk_lf_tree.v rtl/hk_lf_prod.v rtl/hk_lf_csa.v rtl/hk_stab.v rtl/hk_qz_sign.v \
               dv/unit/lf_core/hk_lf_cset_stub.sv
LF_CORE_SVA := dv/checkers/hk_lf_sva.sv dv/checkers/hk_lf_bind.sv dv/checkers/hk_restart_sva.sv \
               dv/checkers/hk_lf_core_sva.sv dv/checkers/hk_lf_core_bind.sv \
               dv/checkers/hk_stab_sva.sv dv/checkers/hk_stab_bind.sv
LF_CORE_SRC := $(LF_CORE_RTL) $(LF_CORE_SVA) dv/unit/lf_core/tb_hk_lf.sv
LF_CORE_GEN := python3 $(CURDIR)/dv/unit/lf_core/make_vectors.py --out vectors.txt
# The trees make large C++ files, so the build is split, unoptimized and narrow
LF_CORE_FLAGS := -Wno-fatal --build-jobs 2 --output-split 20000 --output-split-cfuncs 500 \
                 -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Order 2, swaps to and from the zero set, one load
TESTS += lf_core_o2
lf_core_o2_TOP    := tb_hk_lf
lf_core_o2_SRC    := $(LF_CORE_SRC)
lf_core_o2_ARGS   := +vectors=vectors.txt
lf_core_o2_VFLAGS := $(LF_CORE_FLAGS)
lf_core_o2_PRE    := $(LF_CORE_GEN) --seed 2 --cycles 3000 --bank1 o2 --amp 1.9 --swap-every 40 \
                     --load 1700

# Order 8 driven into overload, swaps to an order-6 set, loads next to swaps
TESTS += lf_core_o8
lf_core_o8_TOP    := tb_hk_lf
lf_core_o8_SRC    := $(LF_CORE_SRC)
lf_core_o8_ARGS   := +vectors=vectors.txt
lf_core_o8_VFLAGS := $(LF_CORE_FLAGS)
lf_core_o8_PRE    := $(LF_CORE_GEN) --seed 3 --cycles 3000 --bank1 o8 --bank0 o6 --bank0-cycle 30 \
                     --amp 1.4 --swap-every 40 --swap-then-load 3 --load 2500

# Swaps cycling through lanes 0 to 3 between orders 4 and 6, with overload bursts
TESTS += lf_core_restart_lanes
lf_core_restart_lanes_TOP    := tb_hk_lf
lf_core_restart_lanes_SRC    := $(LF_CORE_SRC)
lf_core_restart_lanes_ARGS   := +vectors=vectors.txt
lf_core_restart_lanes_VFLAGS := $(LF_CORE_FLAGS)
lf_core_restart_lanes_PRE    := $(LF_CORE_GEN) --seed 4 --cycles 3000 --bank1 o4 --bank0 o6 \
                                --bank0-cycle 30 --freq 0.35 --amp 1.1 --burst 1.9 \
                                --burst-period 23 --burst-len 3 --swap-every 17 --swap-lanes cycle \
                                --swap-then-load 9

# R1: state and base pairs split into large halves of opposite sign every cycle
TESTS += lf_core_r1
lf_core_r1_TOP    := tb_hk_lf
lf_core_r1_SRC    := $(LF_CORE_SRC)
lf_core_r1_ARGS   := +vectors=vectors.txt +split_state +split_base
lf_core_r1_VFLAGS := $(LF_CORE_FLAGS)
lf_core_r1_PRE    := $(LF_CORE_GEN) --seed 5 --cycles 2000 --bank1 o8 --amp 1.0 --burst 1.9 \
                     --burst-period 40 --burst-len 4 --swap-every 20 --swap-limit 1

# Order 6 prepared by the real constant sets, then swaps to and from the zero set
TESTS += lf_core_prep
lf_core_prep_TOP    := tb_hk_lf
lf_core_prep_SRC    := $(filter-out dv/unit/lf_core/hk_lf_cset_stub.sv,$(LF_CORE_SRC)) \
                       rtl/hk_lf_cset.v rtl/hk_lf_cset_bank.v rtl/hk_lf_cset_ctl.v rtl/hk_lf_cset_slot.v \
                       rtl/hk_lf_engine.v rtl/hk_lf_eng_slot.v rtl/hk_lf_eng_rows.v rtl/hk_lf_eng_csa.v \
                       rtl/hk_lf_eng_sum.v rtl/hk_lf_eng_thr.v rtl/hk_lf_eng_cause.v rtl/hk_lf_eng_bank.v \
                       rtl/hk_lf_eng_terms.v rtl/hk_lf_eng_slot_ctl.v rtl/hk_lf_eng_slot_next.v \
                       rtl/hk_lf_eng_slot_osc.v rtl/hk_lf_eng_words.v rtl/hk_lf_eng_ctl.v
lf_core_prep_ARGS   := +vectors=vectors.txt
lf_core_prep_VFLAGS := $(LF_CORE_FLAGS) +define+LF_REAL_CSET
lf_core_prep_PRE    := $(LF_CORE_GEN) --seed 6 --cycles 5200 --prep o6 --freq 0.4 --amp 1.2 \
                       --swap-every 64 --swap-start 4200 --load 4900

# Swaps placed on overload restarts: same sample at lane 0, and two restarts in one block
TESTS += lf_core_overload_swap
lf_core_overload_swap_TOP    := tb_hk_lf
lf_core_overload_swap_SRC    := $(LF_CORE_SRC)
lf_core_overload_swap_ARGS   := +vectors=vectors.txt
lf_core_overload_swap_VFLAGS := $(LF_CORE_FLAGS)
lf_core_overload_swap_PRE    := $(LF_CORE_GEN) --seed 7 --cycles 2500 --bank1 o8 --bank0 o4 \
                                --bank0-cycle 30 --amp 1.5 --swap-every 20 --swap-limit 1 \
                                --overload-swaps 8 --load 2200

# Overloads flagged on even and odd blocks by the base compare alone, from a
# hand-made set without states, with swaps through every lane and loads
TESTS += lf_core_overload_odd
lf_core_overload_odd_TOP    := tb_hk_lf
lf_core_overload_odd_SRC    := $(LF_CORE_SRC)
lf_core_overload_odd_ARGS   := +vectors=vectors.txt
lf_core_overload_odd_VFLAGS := $(LF_CORE_FLAGS)
lf_core_overload_odd_PRE    := $(LF_CORE_GEN) --seed 8 --cycles 3000 --bank1 h-only --h-word 5000000 \
                               --amp 1.9 --freq 0.5 --bank0 o4 --bank0-cycle 30 --swap-every 60 \
                               --swap-lanes cycle --swap-then-load 4
