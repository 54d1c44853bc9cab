# hk_tx4d event, reset, sync and alignment tests, scenarios in tx4d_event_scenarios.py
TX4D_EVENT_CASES := tx4d_event_scenarios.py

$(eval $(call TX4D_TEST,tx4d_queue_independence,51,,,,$(TX4D_EVENT_CASES)))
$(eval $(call TX4D_TEST,tx4d_ingress_events,52,+meas=meas.txt,,,$(TX4D_EVENT_CASES)))
$(eval $(call TX4D_TEST,tx4d_backpressure,53,,,,$(TX4D_EVENT_CASES)))
$(eval $(call TX4D_TEST,tx4d_reset_traffic,54,,,,$(TX4D_EVENT_CASES)))
$(eval $(call TX4D_TEST,tx4d_sync_pending,55,,,,$(TX4D_EVENT_CASES)))
$(eval $(call TX4D_TEST,tx4d_swap_overload,56,,,,$(TX4D_EVENT_CASES)))
$(eval $(call TX4D_TEST,tx4d_overload_fullscale,57,+meas=meas.txt,,,$(TX4D_EVENT_CASES)))
$(eval $(call TX4D_TEST,tx4d_swap_spacing,58,,,,$(TX4D_EVENT_CASES)))

# The hk_tx4d testbench holds one instance, so the second instance of the
# pair runs first in its own simulation of the same image. Both are compared
# with their own model in every cycle, and the scenario script fails when the
# two models differ after the first shared load.
define TX4D_PAIR_TEST
TESTS += $(1)
$(1)_TOP    := tb_hk_tx4d
$(1)_SRC    := $$(TX4D_TB_SRC)
$(1)_PRE     = $$(call tx4_sva_check,$$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP),1) \
               && $$(PYTHON) $(CURDIR)/dv/tests/cases/$(TX4D_EVENT_CASES) $(1) --seed $(2) \
               && { $$(abspath $$(BUILD))/images/$$($(1)_IMAGE)/V$$($(1)_TOP) $$(SIM_PLUS) \
                    +stim=stim_b.txt +apb=apb_b.txt > run_b.log 2>&1; rc=$$$$?; tail -5 run_b.log; \
                    grep -q "TEST PASSED" run_b.log && [ $$$$rc -eq 0 ]; }
$(1)_ARGS   := +stim=stim.txt +apb=apb.txt
$(1)_VFLAGS := $$(TX4_VFLAGS)
endef

$(eval $(call TX4D_PAIR_TEST,tx4d_two_instance,59))
