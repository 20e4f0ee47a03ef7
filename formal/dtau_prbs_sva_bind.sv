bind dtau_prbs_check dtau_prbs_check_sva u_prbs_sva (.*);

bind dtau_link_fsm dtau_lane_test_hold_sva u_test_hold_sva (.*);

bind dtau_exch_lane dtau_exch_test_hold_sva u_test_hold_sva (.*);

bind dtau_out_stage dtau_out_frames_sva u_frames_sva (.*);
