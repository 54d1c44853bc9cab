# hk_tx4d top-level tests
TX4D_F       := rtl/hk_tx4d.f
TX4D_RTL_SRC := $(shell test -f $(TX4D_F) && sed -e 's://.*::' -e 's:#.*::' $(TX4D_F) | grep -v '^[[:space:]]*[-+]' | grep .)
TX4D_TB_SRC  := dv/tb/hk_tb_if.sv dv/tb/hk_tb_pkg.sv $(TX4D_RTL_SRC) $(TX4_CHECKERS) dv/tb/tb_hk_tx4.sv
TX4D_CASES   := $(CURDIR)/dv/tests/cases/tx4d_scenarios.py

# The TX4D tests run the TX4 testbench with HK_TB_TX4D, which swaps in hk_tx4d
# and adds band B's port, stream columns and source. Keep the define in the
# flags, because both builds have the top tb_hk_tx4 and the image key is made
# from the sources and flags only.
TX4D_VFLAGS  := $(TX4_VFLAGS) +define+HK_TB_TX4D

# The arguments are those of TX4_TEST, and a sixth names the scenario file in
# dv/tests/cases (tx4d_scenarios.py when empty)
define TX4D_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_tx4
$(1)_SRC    := $$(TX4D_TB_SRC)
$(1)_PRE     = $$(call tx4_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP),$(if $(5),2,1)) \
               && $$(PYTHON) $(if $(6),$(CURDIR)/dv/tests/cases/$(6),$$(TX4D_CASES)) $(1) --seed $(2)
$(1)_CASES  := $(if $(6),$(CURDIR)/dv/tests/cases/$(6),$$(TX4D_CASES))
$(1)_SEED   := $(2)
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt $(3)
$(1)_VFLAGS := $$(TX4D_VFLAGS) $(4)
endef

$(eval $(call TX4D_TEST,tx4d_e2e_order4,41,+marker_period=256))
$(eval $(call TX4D_TEST,tx4d_e2e_order8,42,+marker_period=256))
$(eval $(call TX4D_TEST,tx4d_cmd_timing,43,))
$(eval $(call TX4D_TEST,tx4d_clamp,44,))

# Dual-band banks in TX4, from the TX4D case file
TESTS += tx4_dual_bank
tx4_dual_bank_TOP    := tb_hk_tx4
tx4_dual_bank_SRC    := $(TX4_TB_SRC)
tx4_dual_bank_PRE     = $(call tx4_sva_check,$(abspath $(BUILD))/images/$(tx4_dual_bank_IMAGE)/V$(tx4_dual_bank_TOP),1) \
                        && $(PYTHON) $(TX4D_CASES) tx4_dual_bank --seed 45
tx4_dual_bank_CASES  := $(TX4D_CASES)
tx4_dual_bank_SEED   := 45
tx4_dual_bank_ARGS   := +stim=stim.txt +apb=apb.txt
tx4_dual_bank_VFLAGS := $(TX4_VFLAGS)
