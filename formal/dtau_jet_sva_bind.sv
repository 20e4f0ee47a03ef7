bind dtau_jet_finder dtau_jet_seeds_sva #(.Cfg(Cfg)) u_jet_seeds_sva (.*);

bind dtau_top dtau_jet_count_sva #(
    .Cfg(Cfg)
) u_jet_count_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .xing_valid_i(u_jet_finder.xing_valid_i),
    .xing_i      (u_jet_finder.xing_i),
    .jet_thr_i   (u_jet_finder.jet_thr_i),
    .raw_et_i    (u_jet_finder.raw_et_i),
    .link_tx_o   (link_tap[4:5])
);
