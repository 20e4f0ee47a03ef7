// Binds the test plan cover points into the design.
bind dtau_link_fsm dtau_cover_link_fsm u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .last_i       (last),
    .load_i       (load_o),
    .align_check_i(align_check),
    .in_window_i  (in_window_i),
    .drop_i       (drop_i),
    .state_i      (state_q),
    .state_next_i (state_d),
    .frame_class_i(frame_class),
    .test_i       (test_i),
    .hold_i       (hold)
);

bind dtau_csr dtau_cover_csr u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .commit_busy_i(commit_busy),
    .refused_i    (write_taken && write_error && commit_busy)
);

bind dtau_seed_finder dtau_cover_seed_finder #(
    .GridCols(GridCols),
    .EtBits  (EtBits)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .core_i     (core_i),
    .max_i      (is_max),
    .et_centre_i(et_centre_i),
    .et_below_i (et_below_i)
);

bind dtau_veto dtau_cover_veto #(
    .Rows    (Rows),
    .Cols    (Cols),
    .WinSlots(WinSlots)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .finish_i    (finish_q),
    .max_i       (max_q),
    .survivor_i  (survivor_q),
    .suppressed_i(suppressed_q),
    .outranked_i (outranked)
);

bind dtau_row_pipe dtau_cover_row_pipe #(
    .RowKeep(RowKeep)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .row_valid_i(row_valid_o),
    .last_row_i (row_index_o == 3'(CoreRows - 1)),
    .clus_i     (clus_o),
    .xing_i     (xing_o)
);

bind dtau_sorter dtau_cover_sorter u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sorted_valid_i (sorted_valid_o),
    .sort_overflow_i(sort_overflow_o)
);

bind dtau_pileup_lut dtau_cover_pileup_lut #(
    .Entries(Entries)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .active_bank_i (active_bank_i),
    .lookup_valid_i(lookup_valid_o),
    .lookup_sec_i  (lookup_sec_o),
    .lookup_ded_i  (lookup_ded_o),
    .scrub_check_i (scrub_check_q),
    .scrub_sec_i   (scrub_sec),
    .scrub_ded_i   (scrub_ded)
);

bind dtau_cand_path dtau_cover_cand_luts #(
    .CalPorts(Keep)
) u_cover (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .active_bank_i      (active_bank_i),
    .cal_read_valid_i   (u_cal_lut.read_valid_q),
    .cal_read_cand_i    (u_cal_lut.read_cand_q),
    .cal_read_init_i    (u_cal_lut.read_init_q),
    .cal_read_bank_i    (u_cal_lut.read_bank_q),
    .cal_word_sec_i     (u_cal_lut.word_sec),
    .cal_word_ded_i     (u_cal_lut.word_ded),
    .cal_scrub_check_i  (u_cal_lut.scrub_check_q),
    .iso_read_valid_i   (u_iso_lut.read_valid_q),
    .iso_read_cand_i    (u_iso_lut.read_cand_q),
    .iso_read_init_i    (u_iso_lut.read_init_q),
    .iso_read_bank_i    (u_iso_lut.read_bank_q),
    .iso_word_sec_i     (u_iso_lut.word_sec),
    .iso_word_ded_i     (u_iso_lut.word_ded),
    .iso_scrub_check_i  (u_iso_lut.scrub_check_q),
    .shape_read_valid_i (u_eg_shape_lut.read_valid_q),
    .shape_read_cand_i  (u_eg_shape_lut.read_cand_q),
    .shape_read_init_i  (u_eg_shape_lut.read_init_q),
    .shape_read_bank_i  (u_eg_shape_lut.read_bank_q),
    .shape_word_sec_i   (u_eg_shape_lut.word_sec),
    .shape_word_ded_i   (u_eg_shape_lut.word_ded),
    .shape_scrub_check_i(u_eg_shape_lut.scrub_check_q),
    .hoe_read_valid_i   (u_eg_hoe_lut.read_valid_q),
    .hoe_read_cand_i    (u_eg_hoe_lut.read_cand_q),
    .hoe_read_init_i    (u_eg_hoe_lut.read_init_q),
    .hoe_read_bank_i    (u_eg_hoe_lut.read_bank_q),
    .hoe_word_sec_i     (u_eg_hoe_lut.word_sec),
    .hoe_word_ded_i     (u_eg_hoe_lut.word_ded),
    .hoe_scrub_check_i  (u_eg_hoe_lut.scrub_check_q),
    .eg_lookup_valid_i  (u_eg_shape_lut.lookup_valid_i),
    .eg_lookup_bank_i   (u_eg_shape_lut.lookup_bank_i),
    .eg_lookup_cand_i   (u_eg_shape_lut.lookup_cand_i)
);

bind dtau_eg_cluster dtau_cover_eg_cluster #(
    .CoreCols(CoreCols)
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .total_i(total)
);

bind dtau_top dtau_cover_eg_links u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .link_tx_i(link_tap)
);

bind dtau_jet_finder dtau_cover_jet_finder #(
    .Cfg(Cfg)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .stream_i    (stream_q),
    .step_i      (step_q),
    .win_raw_i   (win_raw_q),
    .thr_i       (thr_q),
    .seed_stage_i(col_stage_q),
    .seed_i      (seed),
    .row_valid_i (row_valid_o),
    .jets_i      (jets_o)
);

bind dtau_jet_path dtau_cover_jet_path #(
    .MaxJets(dtau_pkg::jet_max(Cfg))
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .active_bank_i  (active_bank_i),
    .sorted_valid_i (sorted_valid),
    .jet_count_i    (sorted_xing.seeds),
    .cand_word_i    (cand_word),
    .ready_product_i(ready_product_q),
    .low_i          (low_q),
    .high_i         (high_q),
    .read_valid_i   (u_jet_lut.read_valid_q),
    .read_cand_i    (u_jet_lut.read_cand_q),
    .read_init_i    (u_jet_lut.read_init_q),
    .read_bank_i    (u_jet_lut.read_bank_q),
    .word_sec_i     (u_jet_lut.word_sec),
    .word_ded_i     (u_jet_lut.word_ded),
    .scrub_check_i  (u_jet_lut.scrub_check_q)
);

bind dtau_tower_sums dtau_cover_tower_sums #(
    .AccBits(AccBits)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .round_i     (tap_q[RoundTap-1]),
    .acc_x_i     (acc_x_q),
    .acc_y_i     (acc_y_q),
    .sums_valid_i(sums_valid_o),
    .sums_i      (sums_o)
);

bind dtau_jet_sums dtau_cover_jet_sums u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .stage_i (valid_q[0]),
    .jet_i   (jet_q),
    .et_i    (et_q),
    .ht_thr_i(ht_thr_i[bank_q])
);

bind dtau_energy_sums dtau_cover_energy_sums u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .xing_valid_i(xing_valid_i),
    .xing_bank_i (xing_i.tag.bank),
    .jet_valid_i (jet_valid_i),
    .jet_word_i  (jet_word_i),
    .jet_bank_i  (xing_q.tag.bank)
);

bind dtau_exch_lane dtau_cover_exchange u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .drop_i       (drop_i),
    .trailer_i    (trailer),
    .frame_class_i(frame_class),
    .state_i      (state_aligned),
    .state_next_i  (state_next),
    .used_i        (result_o.used),
    .test_i        (test_i),
    .hold_i        (trailer && hold_q),
    .load_i        (load),
    .state_before_i(state)
);

bind dtau_ditau dtau_cover_ditau #(
    .MaxCount(MaxCount)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .last_test_i (start_q[TestTap+Pairs-1]),
    .rule_i      (rule),
    .pair_valid_i(pair_valid_o),
    .sub_source_i(sub_o[1:0]),
    .count_i     (count_o),
    .dr2_i       (dr2_o)
);

bind dtau_readout dtau_cover_readout #(
    .Cfg(Cfg)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .l1a_i        (l1a_i),
    .ecr_i        (ecr_i),
    .timing_i     (timing_i),
    .release_lat_i(release_lat_i),
    .ctrl_i       (ctrl_i),
    .queue_i      (u_l1a.queue_o),
    .data_i       (u_l1a.data_o),
    .desc_i       (u_l1a.desc_o),
    .payload_occ_i(status_o.payload_occ),
    .desc_occ_i   (status_o.desc_occ),
    .daq_tx_i     (daq_tx_o),
    .daq_ready_i  (daq_ready_i),
    .busy_i       (busy_o)
);

bind dtau_prbs_check dtau_cover_prbs u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .test_i      (test_i),
    .examine_i   (examine),
    .state_i     (state_q),
    .state_next_i(state_d),
    .loaded_i    (loaded_q),
    .loss_i      (loss),
    .clear_i     (clear_i),
    .add_i       (count2_q),
    .in_flight_i (count || count1_q),
    .status_i    (status_o)
);

bind dtau_out_stage dtau_cover_out_stage u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .test_i   (test_i),
    .inject_i (inject_i),
    .waiting_i(waiting_q),
    .frame_i  (frame_i)
);

bind dtau_csr_test dtau_cover_csr_test #(
    .Checkers(NumCheckers)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .read_i     (read_i),
    .read_word_i(read_word_i),
    .picked_i   (picked),
    .hold_i     (hold_q),
    .status_i   (status)
);
