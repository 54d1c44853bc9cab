bind hk_nco_tap hk_nco_tap_sva u_sva (.*);
