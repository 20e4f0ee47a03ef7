bind dtau_ditau dtau_ditau_sva #(
    .Cfg(Cfg)
) u_ditau_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .xing_start_i(xing_start_i),
    .bank_i      (bank_i),
    .rule_i      (rule_i),
    .tau_word_i  (tau_word_i),
    .lane_tau_i  (lane_tau_i),
    .lane_used_i (lane_used_i),
    .pair_valid_o(pair_valid_o),
    .lead_o      (lead_o),
    .sub_o       (sub_o),
    .count_o     (count_o),
    .dr2_o       (dr2_o)
);
