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
$(eval $(call TX4D_TEST,tx4d_cmd_flush,60,,,,$(TX4D_EVENT_CASES)))

$(eval $(call TX4D_TEST,tx4d_two_instance,59,+stim_b=stim_b.txt +apb_b=apb_b.txt +pair_file=pair.txt,+define+HK_PAIR,pair,$(TX4D_EVENT_CASES)))
