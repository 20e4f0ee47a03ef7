bind dtau_frag_sender dtau_readout_hold_props u_hold_props (.*);
