ENG_RTL := rtl/hk_lf_cset.v rtl/hk_lf_cset_bank.v rtl/hk_lf_cset_ctl.v rtl/hk_lf_cset_slot.v \
           rtl/hk_lf_engine.v rtl/hk_lf_eng_slot.v rtl/hk_lf_eng_rows.v rtl/hk_lf_eng_bank.v \
           rtl/hk_lf_eng_terms.v rtl/hk_lf_eng_words.v \
           rtl/hk_lf_eng_slot_ctl.v rtl/hk_lf_eng_slot_next.v rtl/hk_lf_eng_slot_osc.v \
           rtl/hk_lf_eng_sum.v rtl/hk_lf_eng_csa.v rtl/hk_lf_eng_thr.v \
           rtl/hk_lf_eng_cause.v rtl/hk_lf_eng_ctl.v

TESTS += eng_cset_seed3
eng_cset_seed3_TOP  := tb_hk_lf_cset
eng_cset_seed3_SRC  := $(ENG_RTL) dv/checkers/hk_lf_cset_sva.sv dv/checkers/hk_lf_cset_bind.sv \
                       dv/unit/eng/hk_tb_prep_host.sv dv/unit/eng/tb_hk_lf_cset.sv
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

# Band-edge banks and the limits of the bank format, expected values from eng_ref.py
TESTS += eng_edge_banks
eng_edge_banks_TOP  := tb_hk_lf_cset
eng_edge_banks_SRC  := $(eng_cset_seed3_SRC)
eng_edge_banks_ARGS :=
eng_edge_banks_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/bank_vectors.py --banks loop_banks_edge.txt --seed 5 --out vectors.hex

TESTS += eng_format
eng_format_TOP  := tb_hk_lf_cset
eng_format_SRC  := $(eng_cset_seed3_SRC)
eng_format_ARGS :=
eng_format_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/bank_vectors.py --format --random 3 --seed 7 --out vectors.hex

# Refusals and the cause code of each preparation, on the engine's lf_prep_cause
TESTS += eng_refuse
eng_refuse_TOP    := tb_hk_lf_cset
eng_refuse_SRC    := $(eng_cset_seed3_SRC)
eng_refuse_ARGS   :=
eng_refuse_PRE    := $(PYTHON) $(CURDIR)/dv/unit/eng/eng_ref.py --seed 9 --refused 4 --out vectors.hex

TESTS += eng_causes
eng_causes_TOP    := tb_hk_lf_cset
eng_causes_SRC    := $(eng_cset_seed3_SRC)
eng_causes_ARGS   :=
eng_causes_PRE    := $(PYTHON) $(CURDIR)/dv/unit/eng/bank_vectors.py --banks loop_banks_error.txt --format --random 2 --seed 11 --out vectors.hex

TESTS += eng_edge_causes
eng_edge_causes_TOP    := tb_hk_lf_cset
eng_edge_causes_SRC    := $(eng_cset_seed3_SRC)
eng_edge_causes_ARGS   :=
eng_edge_causes_PRE    := $(PYTHON) $(CURDIR)/dv/unit/eng/bank_vectors.py --banks loop_banks_edge.txt --seed 6 --out vectors.hex

# Dual-band banks of orders 4, 6 and 8, banks whose used band bits are all zero
# with KC2 and KC3 set, and reserved digits in KC2 or KC3, expected values from eng_ref.py
TESTS += eng_cset_dual
eng_cset_dual_TOP  := tb_hk_lf_cset
eng_cset_dual_SRC  := $(eng_cset_seed3_SRC)
eng_cset_dual_ARGS := +dual
eng_cset_dual_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/bank_vectors.py --dual 2 --seed 4 --out vectors.hex

TESTS += eng_cset_dual_seed12
eng_cset_dual_seed12_TOP  := tb_hk_lf_cset
eng_cset_dual_seed12_SRC  := $(eng_cset_seed3_SRC)
eng_cset_dual_seed12_ARGS := +dual
eng_cset_dual_seed12_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/bank_vectors.py --dual 4 --seed 12 --out vectors.hex

# Band-edge banks designed by coef.py, prepared by the model and by eng_ref.py
PY_TESTS += py:dv/model/tests/test_coef_edges.py

# Table of the band-edge banks: scales, threshold and the input range without overload
.PHONY: loop-edges
loop-edges:
	$(PYTHON) dv/unit/eng/edge_banks.py --table $(BUILD)/loop/edge_banks.rst

# One-lane slot sets, expected values from the OSC1 model (hkmodel.osc)
ENG1_SRC := $(ENG_RTL) dv/checkers/hk_lf_cset_sva.sv dv/checkers/hk_lf_cset_bind.sv \
            dv/unit/eng/hk_tb_prep_host.sv dv/unit/eng/tb_hk_lf_cset_slot.sv

TESTS += eng1_slot_sets
eng1_slot_sets_TOP  := tb_hk_lf_cset_slot
eng1_slot_sets_SRC  := $(ENG1_SRC)
eng1_slot_sets_ARGS :=
eng1_slot_sets_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/slot_vectors.py --group tones --seed 1 --out vectors.hex

# Slot words at the ends of their fields and random ones, with resets in mid-preparation
TESTS += eng1_slot_extremes
eng1_slot_extremes_TOP  := tb_hk_lf_cset_slot
eng1_slot_extremes_SRC  := $(ENG1_SRC)
eng1_slot_extremes_ARGS :=
eng1_slot_extremes_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/slot_vectors.py --group extremes --seed 5 --reset 700 --out vectors.hex

# Range errors, banks without an exponent, a state past 48 bits, a digit below the format,
# and good banks after them
TESTS += eng1_slot_errors
eng1_slot_errors_TOP  := tb_hk_lf_cset_slot
eng1_slot_errors_SRC  := $(ENG1_SRC)
eng1_slot_errors_ARGS :=
eng1_slot_errors_PRE  := $(PYTHON) $(CURDIR)/dv/unit/eng/slot_vectors.py --group errors --seed 2 --reset 1500 --out vectors.hex

# Slot sets refused by their input sum and the error cases, on the engine's lf_prep_cause
TESTS += eng1_slot_causes
eng1_slot_causes_TOP    := tb_hk_lf_cset_slot
eng1_slot_causes_SRC    := $(ENG1_SRC)
eng1_slot_causes_ARGS   :=
eng1_slot_causes_PRE    := $(PYTHON) $(CURDIR)/dv/unit/eng/slot_vectors.py --group refused --seed 3 --reset 900 --out vectors.hex
