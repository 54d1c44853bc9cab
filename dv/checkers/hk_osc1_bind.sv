// Attach the OSC1 top checker, with the core signals and the command line of hk_osc
bind hk_osc1 hk_osc1_sva u_sva (
    .*,
    .core_rst_n    (u_core.core_rst_n),
    .reg_cmd_push  (u_core.reg_cmd_push),
    .reg_cmd_type  (u_core.reg_cmd_type),
    .osc_cmd_push  (u_core.osc_cmd_push),
    .osc_cmd_type  (u_core.osc_cmd_type),
    .osc_push_done (u_core.osc_push_done),
    .osc_line_valid(u_core.g_osc1.u_osc.line_valid),
    .seq_gain_valid(u_core.seq_gain_valid)
);
