bind dtau_readout dtau_readout_busy_env u_busy_env (
    .sent     (u_derand.last_word && daq_ready_i),
    .sent_data(u_derand.sent_data),
    .*
);
