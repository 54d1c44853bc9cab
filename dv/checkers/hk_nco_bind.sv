bind hk_nco hk_nco_sva u_sva (.*);
