bind dtau_readout_window_env dtau_formal_reset u_reset (.*);
