rtl/dtau_pkg.sv
rtl/dtau_cand_pkg.sv
rtl/dtau_rst_sync.sv
rtl/dtau_rst_edge.sv
rtl/dtau_timing.sv
rtl/dtau_crc32.sv
rtl/dtau_link_rx.sv
rtl/dtau_deskew.sv
rtl/dtau_lane_state.sv
rtl/dtau_link_fsm.sv
rtl/dtau_prbs_check.sv
rtl/dtau_link_lane.sv
rtl/dtau_exch_lane.sv
rtl/dtau_ram_1p.sv
rtl/dtau_spy.sv
rtl/dtau_grid.sv
rtl/dtau_seed_finder.sv
rtl/dtau_clusterer.sv
rtl/dtau_eg_cluster.sv
rtl/dtau_isolation.sv
rtl/dtau_veto.sv
rtl/dtau_row_stream_sva.sv
rtl/dtau_jet_finder.sv
rtl/dtau_row_pipe.sv
rtl/dtau_secded_enc.sv
rtl/dtau_secded_dec.sv
rtl/dtau_frag_sender.sv
rtl/dtau_derand.sv
rtl/dtau_lut_window.sv
rtl/dtau_lut.sv
rtl/dtau_pileup_lut.sv
rtl/dtau_pileup.sv
rtl/dtau_calib.sv
rtl/dtau_sorter.sv
rtl/dtau_pair_lookup.sv
rtl/dtau_iso_decision.sv
rtl/dtau_eg_decision.sv
rtl/dtau_frame_words.sv
rtl/dtau_out_stage.sv
rtl/dtau_out_framer.sv
rtl/dtau_out_frames.sv
rtl/dtau_tower_sums.sv
rtl/dtau_sums_framer.sv
rtl/dtau_jet_path.sv
rtl/dtau_jet_sums.sv
rtl/dtau_energy_sums.sv
rtl/dtau_ditau.sv
rtl/dtau_ditau_framer.sv
rtl/dtau_exchange.sv
rtl/dtau_lut_status.sv
rtl/dtau_l1a.sv
rtl/dtau_latency_buffer.sv
rtl/dtau_readout.sv
rtl/dtau_cand_path.sv
rtl/dtau_csr_pkg.sv
rtl/dtau_csr_decode.sv
rtl/dtau_csr_link_count.sv
rtl/dtau_csr_exch.sv
rtl/dtau_csr_counters.sv
rtl/dtau_csr_regs.sv
rtl/dtau_csr_window.sv
rtl/dtau_csr_readout.sv
rtl/dtau_csr_test.sv
rtl/dtau_csr.sv
rtl/dtau_top.sv
