// Attach the overload detector checker
bind hk_stab hk_stab_sva u_sva (.*);
