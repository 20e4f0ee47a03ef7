module dtau_seed_count_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input dtau_pkg::dtau_link_t [1:0] link_tx
);

  import dtau_pkg::*;

  localparam int unsigned SummaryWord = 8;

  // FRAME POSITION AND SENT CANDIDATES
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
  logic [SeedCountBits-1:0] seeds;
  logic [SeedCountBits-1:0] presort;
  logic [              4:0] sort;

  assign seeds   = link_tx[0].data[6:0];
  assign presort = link_tx[0].data[13:7];
  assign sort    = link_tx[0].data[18:14];

  always_comb begin
    if (rst_ni && link_tx[0].valid && word == SummaryWord) begin
      seeds_conserved : assert (8'(seeds) == 8'(sent) + 8'(presort) + 8'(sort));
    end
  end

endmodule
