bind dtau_readout dtau_readout_busy_sent_props u_sent_props (
    .sent     (u_derand.last_word && daq_ready_i),
    .sent_data(u_derand.sent_data),
    .*
);
