bind dtau_top dtau_top_latency_props u_props (
    .clk_i  (clk_i),
    .rst_n  (rst_n),
    .rel    (rel),
    .link_tx({
      link_tx_o[7],
      link_tx_o[6],
      link_tx_o[5],
      link_tx_o[4],
      link_tx_o[3],
      link_tx_o[2],
      link_tx_o[1],
      link_tx_o[0]
    })
);
bind dtau_top dtau_formal_reset u_reset (.*);
