bind dtau_derand dtau_readout_hold_env u_hold_env (.*);
