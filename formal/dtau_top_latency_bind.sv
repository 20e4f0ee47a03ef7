bind dtau_top dtau_top_latency_props u_props (
    .clk_i  (clk_i),
    .rst_n  (rst_n),
    .rel    (rel),
    .link_tx({
      link_tap[7],
      link_tap[6],
      link_tap[5],
      link_tap[4],
      link_tap[3],
      link_tap[2],
      link_tap[1],
      link_tap[0]
    })
);
bind dtau_top dtau_formal_reset u_reset (.*);
