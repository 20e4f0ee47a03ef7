bind dtau_lut dtau_secded_sva #(
    .Width(Width),
    .Ports(Ports)
) u_secded_sva (
    .*
);

bind dtau_seed_finder dtau_seed_finder_sva #(.Cfg(Cfg)) u_seed_finder_sva (.*);

bind dtau_row_pipe dtau_row_max_sva #(.Cfg(Cfg)) u_row_max_sva (.*);

bind dtau_timing dtau_timing_sva #(.Cfg(Cfg)) u_timing_sva (.*);

bind dtau_link_fsm dtau_link_fsm_sva #(.Cfg(Cfg)) u_link_fsm_sva (.*);

bind dtau_top dtau_top_latency_sva #(.Cfg(Cfg)) u_latency_sva (.*);

bind dtau_cand_path dtau_seed_count_sva #(.Cfg(Cfg)) u_seed_count_sva (.*);
