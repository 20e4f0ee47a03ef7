bind dtau_readout dtau_readout_busy_sva #(
    .Cfg(Cfg)
) u_busy_sva (
    .sent     (u_derand.sent),
    .sent_data(u_derand.sent_data),
    .*
);
