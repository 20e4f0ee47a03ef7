bind dtau_top dtau_eg_seed_props u_eg_seed_props (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .load     (u_row_pipe.load),
    .grid     (u_row_pipe.et_i),
    .survivor (u_row_pipe.veto_survivor),
    .threshold(u_row_pipe.thr_in_q),
    .link_tx  ({link_tap[3], link_tap[2]})
);

bind dtau_top dtau_seed_count_props u_eg_count_props (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .link_tx({link_tap[3], link_tap[2]})
);

bind dtau_top dtau_formal_reset u_reset (.*);

bind dtau_seed_finder dtau_presort_props u_presort_props (.*);
