// Exchange lanes, di-tau pair finder and the di-tau link.
module dtau_exchange #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input dtau_pkg::dtau_link_t exch_rx_i[dtau_pkg::NumExchLanes],
    input logic drop_i,  // relock, as for the input lanes
    input logic [dtau_pkg::NumExchLanes-1:0] test_i,  // EXCH_TEST
    input logic [dtau_pkg::NumExchLanes-1:0] prbs_clear_i,
    input logic frame_start_i,  // tau frame start, R + 45
    input dtau_pkg::dtau_xing_t frame_xing_i,  // sampled with frame_start_i
    input logic [4:0] sort_overflow_i,  // tau sort overflow, sampled with frame_start_i
    input logic tau_valid_i,
    input logic [PairBits-1:0] tau_index_i,
    input logic [1:0][31:0] tau_word_i,
    input logic [1:0][dtau_pkg::RegionIdBits-1:0] exch_id_i,  // below, above
    input dtau_pkg::dtau_pair_rule_t [1:0] rule_i,  // by bank
    output dtau_pkg::dtau_exch_status_t [dtau_pkg::NumExchLanes-1:0] status_o,
    output dtau_pkg::dtau_prbs_status_t [dtau_pkg::NumExchLanes-1:0] prbs_status_o,
    output dtau_pkg::dtau_link_t tx_next_o
);

  import dtau_pkg::*;

  localparam int unsigned Pairs = Cfg.NumOut / 2;
  localparam int unsigned TauFrameStart = OutputOffset - 1;
  localparam int unsigned StartDelay = DitauFrameStart - TauFrameStart;
  localparam int unsigned HoldFirst = ExchWindowLast + 1;  // lane header check, R + 49
  localparam int unsigned HoldLoad = HoldFirst - TauFrameStart - 2;  // start_q tap of R + 48

  // EXCHANGE LANES
  logic              [NumExchLanes-1:0][Pairs-1:0][31:0] lane_tau;
  logic              [NumExchLanes-1:0]                  result_valid;
  dtau_exch_result_t [NumExchLanes-1:0]                  result;
  dtau_exch_result_t [NumExchLanes-1:0]                  result_q;
  logic              [NumExchLanes-1:0]                  lane_used;
  dtau_tag_t                                             held_tag_q;  // R + 49 to R + 58

  for (genvar lane = 0; lane < NumExchLanes; lane++) begin : gen_lane
    dtau_exch_lane #(
        .Cfg      (Cfg),
        .LaneIndex(lane)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .link_i        (exch_rx_i[lane]),
        .drop_i        (drop_i),
        .test_i        (test_i[lane]),
        .prbs_clear_i  (prbs_clear_i[lane]),
        .xing_start_i  (frame_start_i),
        .tag_i         (held_tag_q),
        .expect_id_i   (exch_id_i[lane/(NumExchLanes/2)]),
        .tau_o         (lane_tau[lane]),
        .result_valid_o(result_valid[lane]),
        .result_o      (result[lane]),
        .status_o      (status_o[lane]),
        .prbs_status_o (prbs_status_o[lane])
    );

    always_ff @(posedge clk_i) begin
      if (result_valid[lane]) result_q[lane] <= result[lane];
    end

    assign lane_used[lane] = result_q[lane].used;
  end

  // CROSSING INFO
  // The tau frame info is held from R + 46 to R + 55, across the di-tau frame
  // start at R + 53. The lanes and the pair finder read the tag from the lane
  // header check at R + 49 to the lane class at R + 58, so a second stage
  // holds it over exactly those ten cycles, with no margin on either side.
  logic       [StartDelay-1:0] start_q;
  dtau_xing_t                  xing_q;
  logic       [           4:0] overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[StartDelay-2:0], frame_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_start_i) begin
      xing_q     <= frame_xing_i;
      overflow_q <= sort_overflow_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_tag_q <= '0;
    end else if (start_q[HoldLoad]) begin
      held_tag_q <= xing_q.tag;
    end
  end

  // PAIR FINDER
  logic                     pair_valid;
  logic [             31:0] lead;
  logic [             31:0] sub;
  logic [PairCountBits-1:0] count;
  logic [      Dr2Bits-1:0] dr2;

  dtau_ditau #(
      .Cfg(Cfg)
  ) u_ditau (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .xing_start_i(frame_start_i),
      .bank_i      (held_tag_q.bank),
      .rule_i      (rule_i),
      .tau_valid_i (tau_valid_i),
      .tau_index_i (tau_index_i),
      .tau_word_i  (tau_word_i),
      .lane_tau_i  (lane_tau),
      .lane_used_i (lane_used),
      .pair_valid_o(pair_valid),
      .lead_o      (lead),
      .sub_o       (sub),
      .count_o     (count),
      .dr2_o       (dr2)
  );

  // DI-TAU FRAME
  dtau_ditau_framer #(
      .Cfg(Cfg)
  ) u_framer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .frame_start_i  (start_q[StartDelay-1]),
      .xing_i         (xing_q),
      .sort_overflow_i(overflow_q),
      .lane_valid_i   (result_valid),
      .lane_result_i  (result),
      .pair_valid_i   (pair_valid),
      .lead_i         (lead),
      .sub_i          (sub),
      .count_i        (count),
      .dr2_i          (dr2),
      .tx_next_o      (tx_next_o)
  );

  // ASSERTIONS
  if (StartDelay < 2 || StartDelay >= CyclesPerBx) begin : gen_delay_check
    $error("dtau_exchange: the di-tau frame must start inside the tau frame slot");
  end

  if (HoldLoad >= StartDelay) begin : gen_hold_check
    $error("dtau_exchange: held tag load outside the start history");
  end

  // Lint takes the reset in the disable clauses for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_start_i |-> ##(StartDelay) start_q[StartDelay-1])
  else $error("dtau_exchange: di-tau word 0 not formed at its cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_q[StartDelay-1] |-> $past(
      frame_start_i, StartDelay
  ))
  else $error("dtau_exchange: di-tau frame without a tau frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_q[StartDelay-1] |-> tx_next_o.valid && tx_next_o.sof)
  else $error("dtau_exchange: di-tau word 0 not formed with its frame start");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_start_i |-> ##(HoldFirst - TauFrameStart) held_tag_q == $past(
      frame_xing_i.tag, HoldFirst - TauFrameStart
  ) ##1 $stable(
      held_tag_q
  ) [* CyclesPerBx - 1])
  else $error("dtau_exchange: held tag not the crossing's from R + 49 to R + 58");

  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid != '0 |-> result_valid == '1)
  else $error("dtau_exchange: lanes judged a crossing in different cycles");
  /* verilator lint_on SYNCASYNCNET */

endmodule
