bind dtau_readout dtau_readout_busy_props u_busy_props (.*);
bind dtau_readout dtau_formal_reset u_reset (.*);
