bind dtau_top dtau_top_pins_props u_pins_props (
    .clk_i(clk_i),
    .rst_n(rst_n),
    .out_test(out_test),
    .frame({
      tx_next[7], tx_next[6], tx_next[5], tx_next[4], tx_next[3], tx_next[2], tx_next[1], tx_next[0]
    }),
    .link_tap({
      link_tap[7],
      link_tap[6],
      link_tap[5],
      link_tap[4],
      link_tap[3],
      link_tap[2],
      link_tap[1],
      link_tap[0]
    }),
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
