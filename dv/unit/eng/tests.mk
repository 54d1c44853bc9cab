ENG_RTL := rtl/hk_lf_cset.v rtl/hk_lf_engine.v rtl/hk_lf_eng_sum.v rtl/hk_lf_eng_csa.v \
           rtl/hk_lf_eng_thr.v

TESTS += eng_cset_seed3
eng_cset_seed3_TOP  := tb_hk_lf_cset
eng_cset_seed3_SRC  := $(ENG_RTL) dv/checkers/hk_lf_cset_sva.sv dv/checkers/hk_lf_cset_bind.sv dv/unit/eng/tb_hk_lf_cset.sv
eng_cset_seed3_ARGS :=
eng_cset_seed3_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/eng_ref.py --seed 3 --out vectors.hex

TESTS += eng_cset_seed8
eng_cset_seed8_TOP  := tb_hk_lf_cset
eng_cset_seed8_SRC  := $(eng_cset_seed3_SRC)
eng_cset_seed8_ARGS :=
eng_cset_seed8_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/eng_ref.py --seed 8 --per-order 3 --out vectors.hex

TESTS += eng_cset_seed21
eng_cset_seed21_TOP  := tb_hk_lf_cset
eng_cset_seed21_SRC  := $(eng_cset_seed3_SRC)
eng_cset_seed21_ARGS :=
eng_cset_seed21_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/eng_ref.py --seed 21 --out vectors.hex
