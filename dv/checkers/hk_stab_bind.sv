// Attach the overload detector checker
bind hk_stab hk_stab_sva #(
    .LANES(LANES),
    .RES  (RES)
) u_sva (.*);
