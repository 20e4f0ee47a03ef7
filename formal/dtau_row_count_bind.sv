bind dtau_top dtau_row_count_props u_row_count_props (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .load     (u_row_pipe.load),
    .grid     (u_row_pipe.et_i),
    .survivor (u_row_pipe.veto_survivor),
    .threshold(u_row_pipe.thr_in_q),
    .row_valid(row_valid),
    .row_index(row_index),
    .clus     (row_clus),
    .xing     (row_xing)
);

bind dtau_top dtau_row_contract_props u_row_contract_props (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .row_valid(row_valid),
    .row_index(row_index),
    .clus     (row_clus),
    .xing     (row_xing)
);

bind dtau_top dtau_formal_reset u_reset (.*);

// The pre-sort lemma is proven on the seed finder alone and assumed here.
bind dtau_seed_finder dtau_presort_props u_presort_props (.*);
