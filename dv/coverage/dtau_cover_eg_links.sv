// Cover points of the e/gamma output links, seen at the ports of the top.
module dtau_cover_eg_links
  import dtau_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input dtau_link_t link_tx_i[NumTxLinks]
);

  localparam int unsigned FirstEgLink = 2;
  localparam int unsigned EgLinks = 2;
  localparam int unsigned SummaryWord = FrameWords - 2;
  localparam int unsigned EtLsb = 19;
  localparam logic [11:0] EtMax = 12'hFFF;

  // WORD INDEX PER LINK
  logic [3:0] word_q[EgLinks];
  logic [3:0] word  [EgLinks];

  for (genvar j = 0; j < EgLinks; j++) begin : g_word
    assign word[j] = link_tx_i[FirstEgLink+j].sof ? 4'd0 : word_q[j];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) word_q[j] <= 4'hF;
      else if (link_tx_i[FirstEgLink+j].valid && word[j] != 4'hF) word_q[j] <= word[j] + 4'd1;
      else word_q[j] <= 4'hF;
    end
  end

  // CANDIDATE WORDS OF EITHER LINK
  logic        cand_seen;
  logic [31:0] cand;

  always_comb begin
    cand_seen = 1'b0;
    cand      = '0;
    for (int j = 0; j < EgLinks; j++) begin
      if (link_tx_i[FirstEgLink+j].valid && word[j] >= 4'd2 && word[j] < 4'(SummaryWord) &&
          link_tx_i[FirstEgLink+j].data[CandValidBit]) begin
        cand_seen = 1'b1;
        cand |= link_tx_i[FirstEgLink+j].data;
      end
    end
  end

  // SUMMARY AND HEADER WORDS
  logic        summary_seen;
  logic [31:0] summary;
  logic        header_seen;
  logic [31:0] header;

  assign summary_seen = link_tx_i[FirstEgLink+1].valid && word[1] == 4'(SummaryWord);
  assign summary = link_tx_i[FirstEgLink+1].data;
  assign header_seen = link_tx_i[FirstEgLink].valid && link_tx_i[FirstEgLink].sof;
  assign header = link_tx_i[FirstEgLink].data;

  c_eg_shape_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_seen && cand[EgShapePassBit]);

  c_eg_hoe_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_seen && cand[EgHoePassBit]);

  c_eg_lut_quality :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_seen && cand[EgQLutBit]);

  c_eg_merged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_seen && cand[EgQMergedBit]);

  c_eg_cluster_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_seen && cand[EgQClusterBit]);

  c_eg_fine_grain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_seen && cand[EgFineGrainBit]);

  c_eg_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cand_seen && cand[EtLsb+:12] == EtMax);

  c_eg_second_link :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      link_tx_i[FirstEgLink+1].valid && word[1] == 4'd2 &&
      link_tx_i[FirstEgLink+1].data[CandValidBit]);

  c_eg_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_seen && header[18]);

  c_eg_shape_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) summary_seen && summary[0]);

  c_eg_shape_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) summary_seen && summary[1]);

  c_eg_hoe_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) summary_seen && summary[2]);

  c_eg_hoe_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) summary_seen && summary[3]);

endmodule
