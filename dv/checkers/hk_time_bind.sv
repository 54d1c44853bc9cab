// Timebase checker binding
bind hk_time hk_time_sva u_sva (.*);
