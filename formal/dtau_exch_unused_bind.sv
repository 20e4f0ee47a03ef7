bind dtau_exch_unused dtau_exch_unused_cut u_cut (
    .rst_ni     (rst_ni),
    .replace_i  (replace_i),
    .fold_sel   (gen_copy[0].u_ditau.fold_sel),
    .lane_pass_q({gen_copy[1].u_ditau.lane_pass_q, gen_copy[0].u_ditau.lane_pass_q}),
    .lane_dr2_q ({gen_copy[1].u_ditau.lane_dr2_q, gen_copy[0].u_ditau.lane_dr2_q}),
    .own_pass_q ({gen_copy[1].u_ditau.own_pass_q, gen_copy[0].u_ditau.own_pass_q}),
    .own_dr2_q  ({gen_copy[1].u_ditau.own_dr2_q, gen_copy[0].u_ditau.own_dr2_q})
);
