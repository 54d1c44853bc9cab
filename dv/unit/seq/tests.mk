# hk_seq unit tests

SEQ_TB_SRC := rtl/hk_copy_reg.v rtl/hk_time.v rtl/hk_seq.v dv/checkers/hk_time_sva.sv dv/checkers/hk_time_bind.sv \
              dv/checkers/hk_seq_sva.sv dv/checkers/hk_seq_bind.sv \
              dv/unit/time/hk_time_model_pkg.sv dv/unit/seq/hk_seq_model_pkg.sv dv/unit/seq/tb_hk_seq.sv

SEQ_TESTS := seq_pairs seq_limits seq_full seq_swap seq_flush seq_flush_sweep seq_reset seq_wrap seq_random_1 \
             seq_random_2
TESTS += $(SEQ_TESTS)
$(foreach test,$(SEQ_TESTS),$(eval $(test)_TOP := tb_hk_seq)$(eval $(test)_SRC := $(SEQ_TB_SRC)))

seq_pairs_ARGS       := +test=pairs +seed=1
seq_limits_ARGS      := +test=limits +seed=2
seq_full_ARGS        := +test=full +seed=3
seq_swap_ARGS        := +test=swap +seed=4
seq_flush_ARGS       := +test=flush +seed=5
seq_flush_sweep_ARGS := +test=sweep +seed=8
seq_reset_ARGS       := +test=reset +seed=6
seq_wrap_ARGS        := +test=wrap +seed=7
seq_random_1_ARGS    := +test=random +seed=11
seq_random_2_ARGS    := +test=random +seed=12

# One lane, as in OSC1
SEQ_P1_TESTS := seq_pairs_p1 seq_limits_p1 seq_full_p1 seq_swap_p1 seq_flush_p1 seq_flush_sweep_p1 seq_reset_p1 \
                seq_wrap_p1 seq_random_1_p1 seq_random_2_p1
TESTS += $(SEQ_P1_TESTS)
$(foreach test,$(SEQ_P1_TESTS),$(eval $(test)_TOP := tb_hk_seq)$(eval $(test)_SRC := $(SEQ_TB_SRC))$(eval $(test)_VFLAGS := -GLANES=1)$(eval $(test)_ARGS := $($(test:_p1=)_ARGS)))

# Band B's queue of TX4D, retune and gain only
SEQ_BAND_B_TESTS := seq_band_b_pairs seq_band_b_limits seq_band_b_full seq_band_b_flush \
                    seq_band_b_flush_sweep seq_band_b_random_1 seq_band_b_random_2
TESTS += $(SEQ_BAND_B_TESTS)
$(foreach test,$(SEQ_BAND_B_TESTS),$(eval $(test)_TOP := tb_hk_seq)$(eval $(test)_SRC := $(SEQ_TB_SRC))$(eval $(test)_VFLAGS := -GBAND_B=1))

seq_band_b_pairs_ARGS       := +test=pairs +seed=21
seq_band_b_limits_ARGS      := +test=limits +seed=22
seq_band_b_full_ARGS        := +test=full +seed=23
seq_band_b_flush_ARGS       := +test=flush +seed=25
seq_band_b_flush_sweep_ARGS := +test=sweep +seed=26
seq_band_b_random_1_ARGS    := +test=random +seed=31
seq_band_b_random_2_ARGS    := +test=random +seed=32
