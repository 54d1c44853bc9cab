// Attach the oscillator slot checker
bind hk_osc hk_osc_sva u_sva (.*);
