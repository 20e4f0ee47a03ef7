bind dtau_readout dtau_readout_order_props u_order_props (.*);
bind dtau_readout dtau_formal_reset u_reset (.*);
