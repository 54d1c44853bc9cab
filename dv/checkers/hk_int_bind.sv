bind hk_int hk_int_sva u_sva (.*);
