// Regional energy sums of towers and jets on the sums link.
module dtau_energy_sums #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_i,
    input logic xing_valid_i,
    input dtau_pkg::dtau_xing_t xing_i,
    input logic [1:0][dtau_pkg::ThrBits-1:0] sum_thr_i,
    input logic [1:0][dtau_pkg::HtThrBits-1:0] ht_thr_i,
    input dtau_pkg::dtau_coef_t [1:0][dtau_pkg::MaxCoreRows-1:0] coef_i,
    input logic jet_valid_i,
    input logic [PairBits-1:0] jet_index_i,
    input logic [1:0][31:0] jet_word_i,
    input logic jet_start_i,
    input dtau_pkg::dtau_xing_t jet_xing_i,
    input logic [4:0] jet_overflow_i,
    input dtau_cand_pkg::dtau_lut_events_t jet_events_i,
    output dtau_pkg::dtau_link_t tx_next_o
);

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam int unsigned JetFrameStart = OutputOffset - 1;
  localparam int unsigned StartDelay = SumsFrameStart - JetFrameStart;

  // TOWER SUMS
  logic             tower_valid;
  dtau_tower_sums_t tower_sums;

  dtau_tower_sums #(
      .Cfg(Cfg)
  ) u_tower_sums (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .et_i        (et_i),
      .xing_valid_i(xing_valid_i),
      .xing_i      (xing_i),
      .sum_thr_i   (sum_thr_i),
      .coef_i      (coef_i),
      .sums_valid_o(tower_valid),
      .sums_o      (tower_sums)
  );

  // JET CROSSING INFO
  // The jet frame info is taken at the jet frame start and held until the
  // sums frame starts, which comes before the next jet frame start. The jet
  // LUT events pass through a delay line, because the jet path clears them
  // with the first pair of the next crossing, before the sums summary word.
  logic             [StartDelay-1:0] start_q;
  dtau_xing_t                        xing_q;
  logic             [           4:0] overflow_q;
  dtau_lut_events_t [StartDelay-1:0] events_q;
  dtau_lut_events_t                  start_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[StartDelay-2:0], jet_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (jet_start_i) begin
      xing_q     <= jet_xing_i;
      overflow_q <= jet_overflow_i;
    end
    events_q <= {events_q[StartDelay-2:0], jet_events_i};
  end

  always_comb begin
    start_events        = '0;
    start_events.pu_sec = xing_q.pu_sec;
    start_events.pu_ded = xing_q.pu_ded;
  end

  // JET SUMS
  logic           jet_sums_valid;
  dtau_jet_sums_t jet_sums;

  dtau_jet_sums #(
      .Cfg(Cfg)
  ) u_jet_sums (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .jet_valid_i (jet_valid_i),
      .jet_index_i (jet_index_i),
      .jet_word_i  (jet_word_i),
      .bank_i      (xing_q.tag.bank),
      .ht_thr_i    (ht_thr_i),
      .coef_i      (coef_i),
      .sums_valid_o(jet_sums_valid),
      .sums_o      (jet_sums)
  );

  // SUMS FRAME
  dtau_sums_framer #(
      .Cfg(Cfg)
  ) u_sums_framer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (start_q[StartDelay-1]),
      .xing_i         (xing_q),
      .sort_overflow_i(overflow_q),
      .start_events_i (start_events),
      .late_events_i  (events_q[StartDelay-1]),
      .tower_i        (tower_sums),
      .jet_i          (jet_sums),
      .tx_next_o      (tx_next_o)
  );

  // ASSERTIONS
  if (StartDelay < 2 || StartDelay >= CyclesPerBx) begin : gen_delay_check
    $error("dtau_energy_sums: the sums frame must start inside the jet frame slot");
  end

  // Lint takes the reset in the disable clauses for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni) jet_start_i |-> !$isunknown(
      jet_xing_i.tag.bank
  ) ##1 !jet_start_i [* CyclesPerBx - 1])
  else $error("dtau_energy_sums: jet frames closer than one crossing");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   jet_valid_i && jet_index_i == '0 |-> $past(
      jet_start_i
  ))
  else $error("dtau_energy_sums: jet pair 0 not after the jet frame start");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   jet_start_i |-> ##(StartDelay) start_q[StartDelay-1])
  else $error("dtau_energy_sums: sums frame start missed its cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tower_valid |-> ##(SumsFrameStart - TowerSumsOut) start_q[StartDelay-1])
  else $error("dtau_energy_sums: tower sums not shown for their frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_q[StartDelay-1] |-> ##(JetSumsOut - SumsFrameStart) jet_sums_valid)
  else $error("dtau_energy_sums: jet sums not shown for their frame");
  /* verilator lint_on SYNCASYNCNET */

endmodule
