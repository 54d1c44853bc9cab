// Command sequencer checker binding
bind hk_seq hk_seq_sva #(
    .LANES (LANES),
    .LANE_W(LANE_W)
) u_sva (.*);
