bind dtau_frag_sender dtau_formal_reset u_reset (.*);
