// Attach the register checker
bind hk_reg hk_reg_sva #(
    .COUNTERS(CNT_NUM),
    .IRQS(IRQ_NUM),
    .BAND_B(TX4D)
) u_sva (.*);
