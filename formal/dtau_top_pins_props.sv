module dtau_top_pins_props (
    input logic                       clk_i,
    input logic                       rst_n,
    input logic                 [7:0] out_test,  // OUT_TEST as the output stages see it
    input dtau_pkg::dtau_link_t [7:0] frame,     // framer words ahead of the output stages
    input dtau_pkg::dtau_link_t [7:0] link_tap,
    input dtau_pkg::dtau_link_t [7:0] link_tx
);

  // LINKS NOT UNDER TEST
  // A link is free in a cycle when its test bit is 0 and no wait for a word 0
  // is left from an earlier test. Its pins then carry the tap word one cycle
  // later.
  logic [7:0] waiting_q;
  logic [7:0] free_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      free_q    <= '0;
    end else begin
      for (int link = 0; link < 8; link++) begin
        waiting_q[link] <= out_test[link]
            || (waiting_q[link] && !(frame[link].valid && frame[link].sof));
        free_q[link] <= !out_test[link] && !waiting_q[link];
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      link0_pins_are_tap : assert (!free_q[0] || link_tx[0] == link_tap[0]);
      link1_pins_are_tap : assert (!free_q[1] || link_tx[1] == link_tap[1]);
      link2_pins_are_tap : assert (!free_q[2] || link_tx[2] == link_tap[2]);
      link3_pins_are_tap : assert (!free_q[3] || link_tx[3] == link_tap[3]);
      link4_pins_are_tap : assert (!free_q[4] || link_tx[4] == link_tap[4]);
      link5_pins_are_tap : assert (!free_q[5] || link_tx[5] == link_tap[5]);
      link6_pins_are_tap : assert (!free_q[6] || link_tx[6] == link_tap[6]);
      link7_pins_are_tap : assert (!free_q[7] || link_tx[7] == link_tap[7]);
    end
  end

endmodule
