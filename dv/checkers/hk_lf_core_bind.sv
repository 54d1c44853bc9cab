// Attach the loop core tree checker
bind hk_lf_core hk_lf_core_sva #(.RES(RES)) u_sva (.*);
