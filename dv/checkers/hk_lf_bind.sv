// Attach the loop core checker
bind hk_lf hk_lf_sva #(
    .LANES(LANES),
    .RES  (RES)
) u_sva (.*);

// Restart copies of the loop sections
bind hk_lf_core hk_restart_sva #(.COPIES(RESTART_COPIES)) u_restart_sva (.*);
bind hk_lf_xout hk_restart_sva u_restart_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .time_restart_early(time_restart_early),
    .restart_copy      (time_restart)
);
bind hk_lf_seg hk_restart_sva u_restart_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .time_restart_early(time_restart_early),
    .restart_copy      (time_restart)
);
