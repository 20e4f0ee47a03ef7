// Reduced build only: four lanes.
bind dtau_top dtau_bank_props u_bank_props (
    .clk_i(clk_i),
    .rst_n(rst_n),
    .rel(rel),
    .seed_thr(seed_thr),
    .ntt_thr(ntt_thr),
    .eg_thr(eg_thr),
    .link_mask(link_mask),
    .lane_mask({
      gen_lane[3].u_lane.u_fsm.mask_q,
      gen_lane[2].u_lane.u_fsm.mask_q,
      gen_lane[1].u_lane.u_fsm.mask_q,
      gen_lane[0].u_lane.u_fsm.mask_q
    }),
    .grid_write(u_grid.word_valid_i),
    .grid_threshold(u_grid.threshold),
    .seed_step(u_row_pipe.stream_q),
    .seed_threshold(u_row_pipe.thr_run_q),
    .eg_threshold(u_row_pipe.eg_thr_run_q),
    .cal_valid(u_cand_path.cal_lookup_valid),
    .cal_bank(u_cand_path.cal_lookup_bank),
    .iso_valid(u_cand_path.iso_lookup_valid),
    .iso_bank(u_cand_path.iso_lookup_bank),
    .eg_valid(u_cand_path.eg_lookup_valid),
    .eg_bank(u_cand_path.eg_lookup_bank),
    .cal_win_write(u_cand_path.u_cal_lut.win_issue && u_cand_path.u_cal_lut.win_req_i.write),
    .cal_win_bank(u_cand_path.u_cal_lut.win_bank),
    .iso_win_write(u_cand_path.u_iso_lut.win_issue && u_cand_path.u_iso_lut.win_req_i.write),
    .iso_win_bank(u_cand_path.u_iso_lut.win_bank),
    .pu_valid(u_pileup.gen_lut.u_lut.read_valid_q),
    .pu_bank(u_pileup.gen_lut.u_lut.read_bank_q),
    .pu_win_write(u_pileup.gen_lut.u_lut.win_write),
    .pu_win_bank(u_pileup.gen_lut.u_lut.win_bank),
    .shape_win_write(u_cand_path.u_eg_shape_lut.win_issue && u_cand_path.u_eg_shape_lut.win_req_i.write),
    .shape_win_bank(u_cand_path.u_eg_shape_lut.win_bank),
    .hoe_win_write(u_cand_path.u_eg_hoe_lut.win_issue && u_cand_path.u_eg_hoe_lut.win_req_i.write),
    .hoe_win_bank(u_cand_path.u_eg_hoe_lut.win_bank)
);

bind dtau_top dtau_formal_reset u_reset (.*);
