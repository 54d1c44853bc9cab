// Command sequencer checker binding
bind hk_seq hk_seq_sva u_sva (.*);
