# Loop bitstream figures: SNR at the test points, noise shape, fs/4 spurs, overload recovery
# The bound checkers are left out because they slow these long runs by a
# quarter, and the loop unit tests already run them.
SNR_SRC := $(sort $(wildcard rtl/hk_copy_reg.v rtl/hk_copy_en.v rtl/hk_lf.v rtl/hk_lf_*.v rtl/hk_qz.v rtl/hk_qz_*.v rtl/hk_stab.v)) \
           rtl/hk_loop.v dv/unit/snr/tb_hk_snr.sv

# Same build settings as the loop unit tests, because hk_lf generates very large functions
SNR_VFLAGS := --build-jobs 2 --output-split 20000 --output-split-cfuncs 500 \
              -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

define SNR_TEST
TESTS += snr_$(1)
snr_$(1)_TOP    := tb_hk_snr
snr_$(1)_SRC    := $$(SNR_SRC)
snr_$(1)_VFLAGS := $(SNR_VFLAGS)
snr_$(1)_PRE    := $(PYTHON) $(CURDIR)/dv/unit/snr/snr_run.py make --test $(1) --dir .
endef

$(eval $(call SNR_TEST,points))
$(eval $(call SNR_TEST,shape))
$(eval $(call SNR_TEST,quarter))
$(eval $(call SNR_TEST,recovery))

# Banks and peak-SNR amplitudes in dv/tests/cases/snr_points.txt and snr_dual.txt
.PHONY: snr-cases
snr-cases:
	$(PYTHON) dv/unit/snr/make_cases.py

# Target 3 over 8 tone phases of 262144 samples, outside CI because it runs
# for about half an hour. Figures in build/tests/snr_points_long/run.log
.PHONY: snr-points-long
snr-points-long: build-snr_points
	@mkdir -p $(BUILD)/tests/snr_points_long
	@cd $(BUILD)/tests/snr_points_long && \
	  $(PYTHON) $(CURDIR)/dv/unit/snr/snr_run.py make --test points_long --dir . > pre.log 2>&1 && \
	  $(abspath $(BUILD))/images/$(snr_points_IMAGE)/Vtb_hk_snr $(SIM_PLUS) > run.log 2>&1; rc=$$?; \
	  tail -30 run.log; grep -q "TEST PASSED" run.log && [ $$rc -eq 0 ]

# The block machine in floating point with exact and with rounded constants,
# outside CI: the inverse-Chebyshev order-4 point at its two levels, and the
# elliptic order-4 point at its peak for comparison
.PHONY: snr-const-rounding
snr-const-rounding:
	$(PYTHON) dv/unit/snr/const_rounding.py --case cheby2_4 --level -10
	$(PYTHON) dv/unit/snr/const_rounding.py --case cheby2_4 --level -20
	$(PYTHON) dv/unit/snr/const_rounding.py --case ellip_4 --level 0

# The block machine with wider constant and state words and with other
# constant roundings, against the float loop, outside CI
.PHONY: snr-const-width
snr-const-width:
	$(PYTHON) dv/unit/snr/const_width.py

# Dual-band points: SNR of each band at its peak level and 10 dB below, its
# in-band noise against the linear prediction, and recovery at the first point
$(eval $(call SNR_TEST,dual_points))
$(eval $(call SNR_TEST,dual_shape))
$(eval $(call SNR_TEST,dual_recovery))

PY_TESTS += py:dv/model/tests/test_coef_dual.py
