// Checker binding for hk_qz
bind hk_qz hk_qz_sva u_sva (.*);
