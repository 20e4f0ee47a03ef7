bind dtau_jet_finder dtau_jet_seeds_sva #(.Cfg(Cfg)) u_jet_seeds_sva (.*);
