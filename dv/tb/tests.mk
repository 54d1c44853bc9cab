# hk_tx4 top-level tests
TX4_RTL_SRC := $(shell test -f $(TX4_F) && sed -e 's://.*::' -e 's:#.*::' $(TX4_F) | grep -v '^[[:space:]]*[-+]' | grep .)
TX4_CHECKERS := $(wildcard dv/checkers/hk_*_sva.sv) $(wildcard dv/checkers/hk_*_bind.sv)
TX4_TB_SRC  := dv/tb/hk_tb_if.sv dv/tb/hk_tb_pkg.sv $(TX4_RTL_SRC) $(TX4_CHECKERS) dv/tb/tb_hk_tx4.sv

TX4_PAIR_SRC := $(TX4_TB_SRC)
TX4_CASES   := $(CURDIR)/dv/tests/cases/tx4_scenarios.py

# The loop filter flattens into one very large function. We compile the top
# at -O0 in small files, so a build takes minutes instead of a quarter hour.
TX4_VFLAGS  := -Wno-TIMESCALEMOD --build-jobs 2 --output-groups 0 --output-split 5000 \
               --output-split-cfuncs 200 -MAKEFLAGS OPT_FAST=-O0

# Every top-level image must hold the state and base range assertions of hk_lf
# for each instance, or the test fails before it runs. We look for their names
# in the binary because Verilator drops assertions silently without --assert.
TX4_SVA := u_core.u_loop.u_lf.u_sva.a_state_range u_core.u_loop.u_lf.u_sva.a_base_range
tx4_sva_check = for name in $(TX4_SVA); do \
  test "$$(grep -ao "g_dut\[[0-9]\]\.u_dut\.$$name" $(1) | sort -u | wc -l)" -eq $(2) \
  || { echo "$$name missing from $(1)"; exit 1; }; done

define TX4_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_tx4
$(1)_SRC    := $$(if $(5),$$(TX4_PAIR_SRC),$$(TX4_TB_SRC))
$(1)_PRE     = $$(call tx4_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP),$(if $(5),2,1)) \
               && $$(PYTHON) $$(TX4_CASES) $(1) --seed $(2)
$(1)_CASES  := $$(TX4_CASES)
$(1)_SEED   := $(2)
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt $(3)
$(1)_VFLAGS := $$(TX4_VFLAGS) $(4)
endef

$(eval $(call TX4_TEST,tx4_e2e_order2,1,+marker_period=256))
$(eval $(call TX4_TEST,tx4_e2e_order4,11,+marker_period=256))
$(eval $(call TX4_TEST,tx4_e2e_order6,12,+marker_period=256))
$(eval $(call TX4_TEST,tx4_e2e_order8,13,+marker_period=256))
$(eval $(call TX4_TEST,tx4_swap_overload,14,))
$(eval $(call TX4_TEST,tx4_swap_overload_lanes,15,))
$(eval $(call TX4_TEST,tx4_center_edges,16,))
$(eval $(call TX4_TEST,tx4_center_edges_o8,23,))
$(eval $(call TX4_TEST,tx4_overload_fullscale,17,+meas=meas.txt))
$(eval $(call TX4_TEST,tx4_sync_pending,18,))
$(eval $(call TX4_TEST,tx4_push_sync,22,))
$(eval $(call TX4_TEST,tx4_latency_order8,19,+meas=meas.txt))
$(eval $(call TX4_TEST,tx4_cmd_timing,2,))
$(eval $(call TX4_TEST,tx4_latency,3,+meas=meas.txt))
$(eval $(call TX4_TEST,tx4_two_instance,4,+stim_b=stim_b.txt +apb_b=apb_b.txt +pair_file=pair.txt,+define+HK_PAIR,pair))
$(eval $(call TX4_TEST,tx4_reset,5,))
$(eval $(call TX4_TEST,tx4_apb_errors,6,))
$(eval $(call TX4_TEST,tx4_ingress_rules,24,))
$(eval $(call TX4_TEST,tx4_reset_states,25,))
$(eval $(call TX4_TEST,tx4_meet_cycle,26,))
$(eval $(call TX4_TEST,tx4_latency_swap,27,+meas=meas.txt))
$(eval $(call TX4_TEST,tx4_wrap,28,))
$(eval $(call TX4_TEST,tx4_bank_refuse,29,))
$(eval $(call TX4_TEST,tx4_sync_repeat,30,))
$(eval $(call TX4_TEST,tx4_reset_access,30,))
$(eval $(call TX4_TEST,tx4_latency_reset,31,+meas=meas.txt))
$(eval $(call TX4_TEST,tx4_sync_rearm,31,))
$(eval $(call TX4_TEST,tx4_sync_arm_write,32,))
$(eval $(call TX4_TEST,tx4_cmd_flush,33,))

# APB master of these tests against a slave with wait states
TESTS += tx4_apb_master
tx4_apb_master_TOP := tb_hk_apb_master
tx4_apb_master_SRC := dv/tb/hk_tb_if.sv dv/tb/hk_tb_pkg.sv dv/tb/tb_hk_apb_master.sv

# Observation path at the top level, scenarios in tx4_obs_scenarios.py
TX4_OBS_CASES := $(CURDIR)/dv/tests/cases/tx4_obs_scenarios.py

define TX4_OBS_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_tx4
$(1)_SRC    := $$(TX4_TB_SRC)
$(1)_PRE     = $$(call tx4_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP),1) \
               && $$(PYTHON) $$(TX4_OBS_CASES) $(1) --seed $(2)
$(1)_CASES  := $$(TX4_OBS_CASES)
$(1)_SEED   := $(2)
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt
$(1)_VFLAGS := $$(TX4_VFLAGS)
endef

$(eval $(call TX4_OBS_TEST,tx4_obs_tone,20))
$(eval $(call TX4_OBS_TEST,tx4_obs_events,21))
$(eval $(call TX4_OBS_TEST,tx4_obs_setup,22))
