// Attach the restart bookkeeping checker
bind hk_lf_seg hk_lf_seg_sva u_sva (.*);
