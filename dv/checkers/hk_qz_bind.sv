// Checker binding for hk_qz
bind hk_qz hk_qz_sva #(.LANES(LANES)) u_sva (.*);
