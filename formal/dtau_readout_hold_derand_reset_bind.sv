bind dtau_derand dtau_formal_reset u_reset (.*);
