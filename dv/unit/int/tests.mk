INT_SRC := rtl/hk_copy_reg.v rtl/hk_int.v rtl/hk_int_hb1.v rtl/hk_int_hb2.v rtl/hk_int_poly.v \
           dv/checkers/hk_int_sva.sv dv/checkers/hk_int_bind.sv dv/unit/hk_tb_vectors.sv \
           dv/unit/int/hk_tb_int_slice.sv dv/unit/int/tb_hk_int.sv
INT_GEN := python3 $(CURDIR)/dv/unit/int/gen_int_vectors.py

TESTS += int_impulse
int_impulse_TOP  := tb_hk_int
int_impulse_SRC  := $(INT_SRC)
int_impulse_ARGS := +vectors=vectors.hex
int_impulse_PRE  := $(INT_GEN) --case impulse --seed 1 --cycles 3000 --phase 0

TESTS += int_random
int_random_TOP  := tb_hk_int
int_random_SRC  := $(INT_SRC)
int_random_ARGS := +vectors=vectors.hex
int_random_PRE  := $(INT_GEN) --case random --seed 2 --cycles 8000 --phase 2

TESTS += int_fullscale
int_fullscale_TOP  := tb_hk_int
int_fullscale_SRC  := $(INT_SRC)
int_fullscale_ARGS := +vectors=vectors.hex
int_fullscale_PRE  := $(INT_GEN) --case fullscale --seed 3 --cycles 3000 --phase 3

TESTS += int_restart
int_restart_TOP  := tb_hk_int
int_restart_SRC  := $(INT_SRC)
int_restart_ARGS := +vectors=vectors.hex
int_restart_PRE  := $(INT_GEN) --case restart --seed 4 --cycles 8000 --phase 1

PY_TESTS += py:dv/unit/int/test_int_taps.py
