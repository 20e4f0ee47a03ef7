module dtau_readout_hold_sva (
    input logic                clk_i,
    input logic                rst_ni,
    input dtau_pkg::dtau_daq_t daq_tx_o,
    input logic                daq_ready_i
);

  // The hold under backpressure and the no-gap rule of the port are the
  // sender's own a_port_hold and a_no_gap, so only this one is added here.

  // Word 0 follows a last word or an idle port
  sof_after_fragment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      daq_tx_o.valid && daq_tx_o.eof && daq_ready_i ##1 daq_tx_o.valid |-> daq_tx_o.sof);

endmodule
