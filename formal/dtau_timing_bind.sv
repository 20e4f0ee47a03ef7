bind dtau_timing dtau_timing_props u_props (.*);
bind dtau_timing dtau_formal_reset u_reset (.*);
