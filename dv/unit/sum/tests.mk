# hk_sum unit tests
SUM_SRC := rtl/hk_sum.v dv/checkers/hk_sum_sva.sv dv/checkers/hk_sum_bind.sv dv/unit/sum/tb_hk_sum.sv

TESTS += sum_random_s1
sum_random_s1_TOP  := tb_hk_sum
sum_random_s1_SRC  := $(SUM_SRC)
sum_random_s1_ARGS := +seed=1

TESTS += sum_random_s2
sum_random_s2_TOP  := tb_hk_sum
sum_random_s2_SRC  := $(SUM_SRC)
sum_random_s2_ARGS := +seed=2
