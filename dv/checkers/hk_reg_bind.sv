// Attach the register checker
bind hk_reg hk_reg_sva u_sva (.*);
