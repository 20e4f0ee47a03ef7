bind dtau_readout dtau_readout_order_sva #(.Cfg(Cfg)) u_order_sva (.*);
