bind dtau_frag_sender dtau_readout_hold_sva u_hold_sva (.*);
