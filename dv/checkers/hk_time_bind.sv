// Timebase checker binding
bind hk_time hk_time_sva #(.LANES(LANES)) u_sva (.*);
