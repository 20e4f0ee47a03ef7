bind dtau_ditau dtau_ditau_test_props u_test_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .xing_start_i  (xing_start_i),
    .tau_word_i    (tau_word_i),
    .lane_tau_i    (lane_tau_i),
    .pair_valid_o  (pair_valid_o),
    .test_sel      (test_sel),
    .fold_sel      (fold_sel),
    .rule          (rule),
    .own_q         (own_q),
    .lane_word     (lane_word),
    .lane_word_q   (lane_word_q),
    .lane_pass_q   (lane_pass_q),
    .lane_dr2_q    (lane_dr2_q),
    .own_pass_q    (own_pass_q),
    .own_dr2_q     (own_dr2_q),
    .own_order_of_q(own_order_of_q)
);

bind dtau_ditau dtau_ditau_fold_props u_fold_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fold_sel      (fold_sel),
    .pair_valid_o  (pair_valid_o),
    .lead_o        (lead_o),
    .sub_o         (sub_o),
    .count_o       (count_o),
    .dr2_o         (dr2_o),
    .lane_used_i   (lane_used_i),
    .own_q         (own_q),
    .lane_word_q   (lane_word_q),
    .lane_pass_q   (lane_pass_q),
    .lane_dr2_q    (lane_dr2_q),
    .own_pass_q    (own_pass_q),
    .own_dr2_q     (own_dr2_q),
    .own_order_of_q(own_order_of_q),
    .best_q        ({lane_best_q, own_best_q})
);
