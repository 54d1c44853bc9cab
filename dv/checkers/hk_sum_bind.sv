// Band sum checker binding
bind hk_sum hk_sum_sva #(.LANES(LANES)) u_sva (.*);
