QZ_SRC := rtl/hk_copy_reg.v rtl/hk_qz.v rtl/hk_qz_sign.v rtl/hk_qz_dither.v dv/checkers/hk_qz_sva.sv \
          dv/checkers/hk_qz_bind.sv dv/unit/qz/tb_hk_qz.sv

TESTS += qz_random_s1
qz_random_s1_TOP  := tb_hk_qz
qz_random_s1_SRC  := $(QZ_SRC)
qz_random_s1_ARGS := +seed=1

TESTS += qz_random_s2
qz_random_s2_TOP  := tb_hk_qz
qz_random_s2_SRC  := $(QZ_SRC)
qz_random_s2_ARGS := +seed=2
