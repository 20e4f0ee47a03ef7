bind dtau_exchange dtau_exch_lanes_sva u_lanes_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .link_i        ({exch_rx_i[3], exch_rx_i[2], exch_rx_i[1], exch_rx_i[0]}),
    .xing_start_i  (frame_start_i),
    .xing_tag_i    (frame_xing_i.tag),
    .exch_id_i     (exch_id_i),
    .result_valid_o(result_valid),
    .result_o      (result)
);
