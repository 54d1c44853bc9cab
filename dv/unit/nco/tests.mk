NCO_SRC := rtl/hk_copy_reg.v rtl/hk_nco.v rtl/hk_nco_tap.v rtl/hk_nco_phase.v rtl/hk_nco_mix.v \
           rtl/hk_nco_table.v dv/checkers/hk_nco_sva.sv dv/checkers/hk_nco_bind.sv \
           dv/checkers/hk_nco_tap_sva.sv dv/checkers/hk_nco_tap_bind.sv dv/unit/hk_tb_vectors.sv \
           dv/unit/nco/hk_tb_nco_slice.sv dv/unit/nco/tb_hk_nco.sv
NCO_GEN := python3 $(CURDIR)/dv/unit/nco/gen_nco_vectors.py

TESTS += nco_retune
nco_retune_TOP  := tb_hk_nco
nco_retune_SRC  := $(NCO_SRC)
nco_retune_ARGS := +vectors=vectors.hex
nco_retune_PRE  := $(NCO_GEN) --case retune --seed 1 --cycles 600

TESTS += nco_gain
nco_gain_TOP  := tb_hk_nco
nco_gain_SRC  := $(NCO_SRC)
nco_gain_ARGS := +vectors=vectors.hex
nco_gain_PRE  := $(NCO_GEN) --case gain --seed 2 --cycles 600

TESTS += nco_undo
nco_undo_TOP  := tb_hk_nco
nco_undo_SRC  := $(NCO_SRC)
nco_undo_ARGS := +vectors=vectors.hex
nco_undo_PRE  := $(NCO_GEN) --case undo --seed 3 --cycles 600

TESTS += nco_random
nco_random_TOP  := tb_hk_nco
nco_random_SRC  := $(NCO_SRC)
nco_random_ARGS := +vectors=vectors.hex
nco_random_PRE  := $(NCO_GEN) --case random --seed 4 --cycles 4000

PY_TESTS += py:dv/unit/nco/test_nco_table.py

TESTS += fe_chain
fe_chain_TOP  := tb_hk_fe
fe_chain_SRC  := rtl/hk_copy_reg.v rtl/hk_int.v rtl/hk_int_hb1.v rtl/hk_int_hb2.v rtl/hk_int_poly.v \
                 rtl/hk_nco.v rtl/hk_nco_tap.v rtl/hk_nco_phase.v rtl/hk_nco_mix.v rtl/hk_nco_table.v \
                 dv/checkers/hk_int_sva.sv dv/checkers/hk_int_bind.sv \
                 dv/checkers/hk_nco_sva.sv dv/checkers/hk_nco_bind.sv \
                 dv/checkers/hk_nco_tap_sva.sv dv/checkers/hk_nco_tap_bind.sv \
                 dv/unit/hk_tb_vectors.sv dv/unit/int/hk_tb_int_slice.sv \
                 dv/unit/nco/hk_tb_nco_slice.sv dv/unit/nco/tb_hk_fe.sv
fe_chain_ARGS := +vectors=vectors.hex
fe_chain_PRE  := python3 $(CURDIR)/dv/unit/nco/gen_fe_vectors.py --seed 5 --cycles 3000
