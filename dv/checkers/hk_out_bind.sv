// Attach the output checker
bind hk_out hk_out_sva #(.LANES(LANES)) u_sva (.*);
