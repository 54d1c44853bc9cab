// Checker binding for hk_lf_cset
bind hk_lf_cset hk_lf_cset_sva #(.LANES(LANES)) u_sva (.*);
