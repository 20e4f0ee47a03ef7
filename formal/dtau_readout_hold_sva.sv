module dtau_readout_hold_sva (
    input logic                clk_i,
    input logic                rst_ni,
    input dtau_pkg::dtau_daq_t daq_tx_o,
    input logic                daq_ready_i
);

  port_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      daq_tx_o.valid && !daq_ready_i |=> daq_tx_o.valid && $stable(
      {daq_tx_o.data, daq_tx_o.sof, daq_tx_o.eof}
  ));

  no_gap_in_fragment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      daq_tx_o.valid && !daq_tx_o.eof |=> daq_tx_o.valid);

  // Word 0 follows a last word or an idle port
  sof_after_fragment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      daq_tx_o.valid && daq_tx_o.eof && daq_ready_i ##1 daq_tx_o.valid |-> daq_tx_o.sof);

endmodule
