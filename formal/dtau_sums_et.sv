module dtau_sums_et #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] et_i,
    input logic [Rows-1:0][Cols-1:0] valid_i,
    input logic xing_valid_i,
    input dtau_pkg::dtau_xing_t xing_i,
    input logic [1:0][dtau_pkg::ThrBits-1:0] sum_thr_i,
    input logic [1:0][dtau_pkg::HtThrBits-1:0] ht_thr_i,
    input dtau_pkg::dtau_coef_t [1:0][dtau_pkg::MaxCoreRows-1:0] coef_i,
    input logic jet_valid_i,
    input logic [PairBits-1:0] jet_index_i,
    input logic [1:0][31:0] jet_word_i,
    input dtau_pkg::dtau_xing_t jet_xing_i,
    input logic [4:0] jet_overflow_i,
    input dtau_cand_pkg::dtau_lut_events_t jet_events_i
);

  import dtau_pkg::*;

  // The jet frame starts one cycle before its word 0 leaves.
  localparam int unsigned StrobeToJetStart = OutputOffset - 1 - GridPresent;

  logic [StrobeToJetStart:1] strobe_q;
  dtau_link_t link_tx;
  dtau_link_t tx_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
    end else begin
      strobe_q <= {strobe_q[StrobeToJetStart-1:1], xing_valid_i};
    end
  end

  dtau_energy_sums #(
      .Cfg(Cfg)
  ) u_energy_sums (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .et_i          (et_i),
      .xing_valid_i  (xing_valid_i),
      .xing_i        (xing_i),
      .sum_thr_i     (sum_thr_i),
      .ht_thr_i      (ht_thr_i),
      .coef_i        (coef_i),
      .jet_valid_i   (jet_valid_i),
      .jet_index_i   (jet_index_i),
      .jet_word_i    (jet_word_i),
      .jet_start_i   (strobe_q[StrobeToJetStart]),
      .jet_xing_i    (jet_xing_i),
      .jet_overflow_i(jet_overflow_i),
      .jet_events_i  (jet_events_i),
      .tx_next_o     (tx_next)
  );

  dtau_out_stage u_out_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .frame_i   (tx_next),
      .test_i    (1'b0),
      .inject_i  (1'b0),
      .link_o    (link_tx),
      .tap_o     (),
      .replaced_o()
  );

  // ENVIRONMENT AND PROPERTIES
  dtau_grid_hold_env u_env (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_valid_i(xing_valid_i),
      .raw_et_i    (et_i),
      .et_i        (et_i),
      .valid_i     (valid_i)
  );

  dtau_sums_et_props u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_valid_i(xing_valid_i),
      .xing_i      (xing_i),
      .sum_thr_i   (sum_thr_i),
      .et_i        (et_i),
      .link_tx_o   (link_tx)
  );

  dtau_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

endmodule
