module dtau_jet_conserve_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input dtau_pkg::dtau_link_t [1:0] link_tx
);

  import dtau_pkg::*;

  localparam int unsigned SummaryWord = 8;

  // FRAME POSITION AND SENT JETS
  logic [3:0] word;
  logic [4:0] sent;

  dtau_frame_count u_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .link_tx(link_tx),
      .word_o (word),
      .sent_o (sent)
  );

  // SUMMARY FIELDS
  logic [JetCountBits-1:0] jets;
  logic [             4:0] overflow;

  assign jets     = link_tx[0].data[6:0];
  assign overflow = link_tx[0].data[18:14];

  always_comb begin
    if (rst_ni && link_tx[0].valid && word == SummaryWord) begin
      jets_conserved : assert (8'(jets) == 8'(sent) + 8'(overflow));
      jets_sent_first :
      assert (8'(sent) == ((8'(jets) < 8'(Cfg.NumOut)) ? 8'(jets) : 8'(Cfg.NumOut)));
    end
  end

endmodule
