// Attach the observation checkers
bind hk_obs_chan hk_obs_sva u_sva (.*);
bind hk_obs_cic hk_obs_cic_sva u_sva (.*);
bind hk_obs_power hk_obs_power_sva u_sva (.*);
