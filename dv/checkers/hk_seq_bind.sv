// Command sequencer checker binding
bind hk_seq hk_seq_sva #(
    .LANES(LANES),
    .LANE_W(LANE_W),
    .QDEPTH(SEQ_QDEPTH),
    .TIME_W(SEQ_TIME_W),
    .SEQ_TYPES(SEQ_TYPES)
) u_sva (.*);
