// Attach the register checker
bind hk_reg hk_reg_sva #(.COUNTERS(CNT_NUM)) u_sva (.*);
