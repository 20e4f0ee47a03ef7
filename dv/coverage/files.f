dv/coverage/dtau_cover_link_fsm.sv
dv/coverage/dtau_cover_lut_events.sv
dv/coverage/dtau_cover_cand_luts.sv
dv/coverage/dtau_cover_eg_cluster.sv
dv/coverage/dtau_cover_pileup_lut.sv
dv/coverage/dtau_cover_csr.sv
dv/coverage/dtau_cover_seed_finder.sv
dv/coverage/dtau_cover_veto.sv
dv/coverage/dtau_cover_row_pipe.sv
dv/coverage/dtau_cover_sorter.sv
dv/coverage/dtau_cover_eg_links.sv
dv/coverage/dtau_cover_jet_finder.sv
dv/coverage/dtau_cover_jet_path.sv
dv/coverage/dtau_cover_tower_sums.sv
dv/coverage/dtau_cover_jet_sums.sv
dv/coverage/dtau_cover_energy_sums.sv
dv/coverage/dtau_cover_exchange.sv
dv/coverage/dtau_cover_ditau.sv
dv/coverage/dtau_cover_readout.sv
dv/coverage/dtau_cover_prbs.sv
dv/coverage/dtau_cover_out_stage.sv
dv/coverage/dtau_cover_csr_test.sv
dv/coverage/dtau_cover_bind.sv
