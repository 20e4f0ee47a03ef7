bind dtau_readout dtau_readout_busy_env u_busy_env (
    .sent     (u_derand.sent),
    .sent_data(u_derand.sent_data),
    .*
);
