bind dtau_readout dtau_readout_window_sva #(
    .Cfg(Cfg)
) u_window_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .l1a_i        (l1a_i),
    .timing_i     (timing_i),
    .rel_i        (rel_i),
    .ctrl_i       (ctrl_i),
    .release_lat_i(release_lat_i),
    .link_tx_i    (link_tx_i),
    .queue        (frag_queue),
    .data         (frag_data),
    .no_data      (frag_desc.flags.no_data),
    .write_next   (u_latency_buffer.write_next),
    .read_next    (u_latency_buffer.read_next),
    .row_valid    (row_valid),
    .row_index    (row_index),
    .row          (row)
);
