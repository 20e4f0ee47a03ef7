bind dtau_lut dtau_secded_sva #(
    .Width(Width),
    .Ports(Ports)
) u_secded_sva (.*);

bind dtau_seed_finder dtau_seed_finder_sva #(.Cfg(Cfg)) u_seed_finder_sva (.*);

bind dtau_row_pipe dtau_row_max_sva #(.Cfg(Cfg)) u_row_max_sva (.*);

bind dtau_timing dtau_timing_sva #(.Cfg(Cfg)) u_timing_sva (.*);

bind dtau_link_fsm dtau_link_fsm_sva #(.Cfg(Cfg)) u_link_fsm_sva (.*);

// The frame timing is checked on the framer words at the taps, since a link
// under test carries the pattern instead.
bind dtau_top dtau_top_latency_sva #(
    .Cfg(Cfg)
) u_latency_sva (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .rel      (rel),
    .link_tx_o(link_tap)
);

bind dtau_top dtau_seed_sva #(
    .Cfg(Cfg)
) u_seed_sva (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .load     (u_row_pipe.load),
    .grid     (u_row_pipe.et_i),
    .survivor (u_row_pipe.veto_survivor),
    .threshold(u_row_pipe.thr_in_q),
    .row_valid(row_valid),
    .row_index(row_index),
    .clus     (row_clus),
    .xing     (row_xing),
    .link_tx_o(link_tap[0:1])
);

// The e/gamma links carry the seed count and the pre-sort overflow of the
// tau links, with the e/gamma sort overflow.
bind dtau_top dtau_seed_sva #(
    .Cfg(Cfg)
) u_eg_seed_sva (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .load     (u_row_pipe.load),
    .grid     (u_row_pipe.et_i),
    .survivor (u_row_pipe.veto_survivor),
    .threshold(u_row_pipe.thr_in_q),
    .row_valid(row_valid),
    .row_index(row_index),
    .clus     (row_clus),
    .xing     (row_xing),
    .link_tx_o(link_tap[2:3])
);

bind dtau_top dtau_row_contract_sva #(
    .Cfg(Cfg)
) u_row_contract_sva (
    .clk_i    (clk_i),
    .rst_n    (rst_n),
    .row_valid(row_valid),
    .row_index(row_index),
    .clus     (row_clus),
    .xing     (row_xing)
);

bind dtau_seed_finder dtau_presort_sva #(.Cfg(Cfg)) u_presort_sva (.*);

bind dtau_top dtau_bank_sva #(
    .Cfg(Cfg)
) u_bank_sva (
    .clk_i         (clk_i),
    .rst_n         (rst_n),
    .rel           (rel),
    .seed_thr      (seed_thr),
    .ntt_thr       (ntt_thr),
    .link_mask     (link_mask),
    .grid_write    (u_grid.word_valid_i),
    .grid_threshold(u_grid.threshold),
    .seed_step     (u_row_pipe.stream_q),
    .seed_threshold(u_row_pipe.thr_run_q),
    .cal_valid     (u_cand_path.cal_lookup_valid),
    .cal_bank      (u_cand_path.cal_lookup_bank),
    .iso_valid     (u_cand_path.iso_lookup_valid),
    .iso_bank      (u_cand_path.iso_lookup_bank),
    .cal_win_write (u_cand_path.u_cal_lut.win_issue && u_cand_path.u_cal_lut.win_req_i.write),
    .cal_win_bank  (u_cand_path.u_cal_lut.win_bank),
    .iso_win_write (u_cand_path.u_iso_lut.win_issue && u_cand_path.u_iso_lut.win_req_i.write),
    .iso_win_bank  (u_cand_path.u_iso_lut.win_bank)
);

bind dtau_lut dtau_lut_bank_sva #(
    .Words  (Words),
    .Width  (Width),
    .Ports  (Ports),
    .Default(Default)
) u_bank_sva (
    .win_write(win_req_i.write),
    .win_addr (win_req_i.addr[AddrBits-1:0]),
    .*
);
