// Attach the loop core checker
bind hk_lf hk_lf_sva u_sva (.*);
