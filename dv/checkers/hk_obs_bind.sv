// Attach the observation checkers
bind hk_obs_chan hk_obs_sva u_sva (.*);
bind hk_obs_chan hk_obs_cic_sva #(
    .LANES(LANES)
) u_cic_sva (
    .*,
    .cic_ratio_log2(u_cic.cic_ratio_log2),
    .last_first    (u_cic.last_first),
    .pick          (u_cic.pick),
    .pick_first    (u_cic.pick_first),
    .window_valid  (u_cic.window_valid),
    .cic_u_i       (u_cic.cic_u_i),
    .cic_u_q       (u_cic.cic_u_q),
    .cic_valid     (u_cic.cic_valid)
);
bind hk_obs_power hk_obs_power_sva u_sva (.*);
