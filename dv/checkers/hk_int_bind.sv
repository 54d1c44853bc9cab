bind hk_int hk_int_sva #(.RESTART_COPIES(RESTART_COPIES)) u_sva (.*);
