bind dtau_top dtau_sums_et_sva #(
    .Cfg(Cfg)
) u_sums_et_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .xing_valid_i(u_energy_sums.xing_valid_i),
    .xing_i      (u_energy_sums.xing_i),
    .sum_thr_i   (u_energy_sums.sum_thr_i),
    .et_i        (u_energy_sums.et_i),
    .link_tx_o   (link_tap[SumsLink])
);
