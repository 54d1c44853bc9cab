// Attach the loop core checker
bind hk_lf hk_lf_sva #(.LANES(LANES)) u_sva (.*);
