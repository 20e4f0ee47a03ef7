module dtau_jet_count_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols
) (
    input logic                                                                   clk_i,
    input logic                                                                   rst_ni,
    input logic                                                                   xing_valid_i,
    input dtau_pkg::dtau_xing_t                                                   xing_i,
    input logic                 [     1:0][dtau_pkg::ThrBits-1:0]                 jet_thr_i,
    input logic                 [Rows-1:0][             Cols-1:0][Cfg.EtBits-1:0] raw_et_i,
    input dtau_pkg::dtau_link_t [     1:0]                                        link_tx
);

  import dtau_pkg::*;

  localparam int unsigned SummaryWord = 8;
  localparam int unsigned StrobeToSummary = OutputOffset + SummaryWord - GridPresent;

  // JET COUNT OF THE GRID AT THE STROBE
  logic [7:0] count_ref;

  dtau_jet_ref #(
      .Cfg(Cfg)
  ) u_ref (
      .raw_et_i   (raw_et_i),
      .threshold_i(jet_thr_i[xing_i.tag.bank]),
      .seed_o     (),
      .count_o    (count_ref)
  );

  logic [StrobeToSummary:1] strobe_q;
  logic [StrobeToSummary:1][7:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
    end else begin
      strobe_q <= {strobe_q[StrobeToSummary-1:1], xing_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    count_q <= {count_q[StrobeToSummary-1:1], count_ref};
  end

  // FRAME POSITION
  logic [3:0] word;

  dtau_frame_count u_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .link_tx(link_tx),
      .word_o (word),
      .sent_o ()
  );

  // SUMMARY FIELDS
  logic [JetCountBits-1:0] jets;
  logic [             6:0] gap;

  assign jets = link_tx[0].data[6:0];
  assign gap  = link_tx[0].data[13:7];

  always_comb begin
    if (rst_ni && link_tx[0].valid && word == SummaryWord) begin
      summary_gap_zero : assert (gap == '0);
    end
    if (rst_ni && strobe_q[StrobeToSummary]) begin
      summary_on_time : assert (link_tx[0].valid && word == SummaryWord);
      jet_count_of_grid : assert (8'(jets) == count_q[StrobeToSummary]);
    end
  end

endmodule
