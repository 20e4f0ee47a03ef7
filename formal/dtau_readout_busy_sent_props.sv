module dtau_readout_busy_sent_props (
    input logic                           rst_ni,
    input logic                           sent,
    input logic                           sent_data,
    input dtau_pkg::dtau_readout_status_t status_o
);

  always_comb begin
    if (rst_ni && sent) begin
      sent_was_queued : assert (status_o.desc_occ != '0);
      if (sent_data) begin
        sent_data_was_queued : assert (status_o.payload_occ != '0);
      end else begin
        sent_no_data_was_queued : assert (status_o.payload_occ < status_o.desc_occ);
      end
    end
  end

endmodule
