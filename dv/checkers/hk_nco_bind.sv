bind hk_nco hk_nco_sva #(.RESTART_COPIES(RESTART_COPIES)) u_sva (.*);
