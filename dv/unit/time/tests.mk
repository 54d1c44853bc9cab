# hk_time unit tests

TIME_TB_SRC := rtl/hk_time.v dv/checkers/hk_time_sva.sv dv/checkers/hk_time_bind.sv \
               dv/unit/time/hk_time_model_pkg.sv dv/unit/time/tb_hk_time.sv

TESTS += time_directed
time_directed_TOP  := tb_hk_time
time_directed_SRC  := $(TIME_TB_SRC)
time_directed_ARGS := +test=directed

TESTS += time_random
time_random_TOP  := tb_hk_time
time_random_SRC  := $(TIME_TB_SRC)
time_random_ARGS := +test=random +seed=7

# One lane, as in OSC1
TESTS += time_directed_p1
time_directed_p1_TOP    := tb_hk_time
time_directed_p1_SRC    := $(TIME_TB_SRC)
time_directed_p1_VFLAGS := -GLANES=1
time_directed_p1_ARGS   := +test=directed

TESTS += time_random_p1
time_random_p1_TOP    := tb_hk_time
time_random_p1_SRC    := $(TIME_TB_SRC)
time_random_p1_VFLAGS := -GLANES=1
time_random_p1_ARGS   := +test=random +seed=8
