bind dtau_seed_finder dtau_presort_props u_presort_props (.*);

bind dtau_seed_finder dtau_formal_reset u_reset (.*);
