// Attach the slot core checker
bind hk_lf_slot hk_lf_slot_sva #(
    .RESTART_COPIES(RESTART_COPIES),
    .RES           (RES)
) u_sva (.*);
