module dtau_readout_hold_props (
    input logic                clk_i,
    input logic                rst_ni,
    input dtau_pkg::dtau_daq_t daq_tx_o,
    input logic                daq_ready_i
);

  // PORT HISTORY
  logic                stalled_q;  // valid and not ready in the previous cycle
  logic                open_q;  // valid, not the last word, in the previous cycle
  logic                ended_q;  // handshake of a last word in the previous cycle
  dtau_pkg::dtau_daq_t port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      open_q <= 1'b0;
      ended_q <= 1'b0;
    end else begin
      stalled_q <= daq_tx_o.valid && !daq_ready_i;
      open_q <= daq_tx_o.valid && !daq_tx_o.eof;
      ended_q <= daq_tx_o.valid && daq_tx_o.eof && daq_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    port_q <= daq_tx_o;
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      port_held : assert (!stalled_q || daq_tx_o == port_q);
      no_gap_in_fragment : assert (!open_q || daq_tx_o.valid);
      sof_after_fragment : assert (!(ended_q && daq_tx_o.valid) || daq_tx_o.sof);
    end
  end

endmodule
