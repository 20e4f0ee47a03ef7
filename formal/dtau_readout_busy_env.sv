module dtau_readout_busy_env (
    input logic                           rst_ni,
    input logic                           sent,
    input logic                           sent_data,
    input dtau_pkg::dtau_readout_status_t status_o
);

  // The sender is cut in the unbounded task. A fragment may end in any
  // cycle, but only one that was queued, as the order proof checks.
  always_comb begin
    if (rst_ni && sent) begin
      sent_was_queued : assume (status_o.desc_occ != '0);
      if (sent_data) begin
        sent_data_was_queued : assume (status_o.payload_occ != '0);
      end else begin
        sent_no_data_was_queued : assume (status_o.payload_occ < status_o.desc_occ);
      end
    end
  end

endmodule
