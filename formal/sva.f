formal/dtau_secded_sva.sv
formal/dtau_seed_finder_sva.sv
formal/dtau_row_max_sva.sv
formal/dtau_timing_sva.sv
formal/dtau_link_fsm_sva.sv
formal/dtau_top_latency_sva.sv
formal/dtau_grid_seeds.sv
formal/dtau_seed_sva.sv
formal/dtau_row_contract_sva.sv
formal/dtau_presort_sva.sv
formal/dtau_bank_sva.sv
formal/dtau_lut_bank_sva.sv
formal/dtau_sva_bind.sv
formal/dtau_jet_ref.sv
formal/dtau_jet_seeds_sva.sv
formal/dtau_jet_count_sva.sv
formal/dtau_jet_sva_bind.sv
formal/dtau_sums_ref.sv
formal/dtau_sums_et_sva.sv
formal/dtau_sums_sva_bind.sv
formal/dtau_ditau_rule_pkg.sv
formal/dtau_ditau_ref.sv
formal/dtau_ditau_fold_ref.sv
formal/dtau_ditau_sva.sv
formal/dtau_ditau_sva_bind.sv
formal/dtau_ditau_parts_sva.sv
formal/dtau_ditau_parts_sva_bind.sv
formal/dtau_exch_lanes_sva.sv
formal/dtau_exch_sva_bind.sv
formal/dtau_readout_hold_sva.sv
formal/dtau_readout_hold_sva_bind.sv
formal/dtau_readout_window_sva.sv
formal/dtau_readout_window_sva_bind.sv
formal/dtau_readout_order_sva.sv
formal/dtau_readout_order_sva_bind.sv
formal/dtau_readout_busy_sva.sv
formal/dtau_readout_busy_sva_bind.sv
formal/dtau_prbs_ref_pkg.sv
formal/dtau_prbs_check_sva.sv
formal/dtau_lane_test_hold_sva.sv
formal/dtau_exch_test_hold_sva.sv
formal/dtau_out_frames_sva.sv
formal/dtau_prbs_sva_bind.sv
