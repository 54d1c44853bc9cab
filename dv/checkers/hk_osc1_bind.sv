// Attach the OSC1 top checker, with the command line of hk_osc
bind hk_osc1 hk_osc1_sva u_sva (
    .*,
    .osc_line_valid(u_osc.line_valid),
    .time_restart  (u_osc.time_restart)
);
