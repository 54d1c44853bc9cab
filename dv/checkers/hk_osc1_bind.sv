// Attach the OSC1 top checker
bind hk_osc1 hk_osc1_sva u_sva (.*);
