bind dtau_readout dtau_readout_busy_sent_props u_sent_props (
    .sent     (u_derand.sent),
    .sent_data(u_derand.sent_data),
    .*
);
