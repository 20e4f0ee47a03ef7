module dtau_ditau_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2
) (
    input logic                                                                     clk_i,
    input logic                                                                     rst_ni,
    input logic                                                                     xing_start_i,
    input logic                                                                     bank_i,
    input dtau_pkg::dtau_pair_rule_t [                        1:0]                  rule_i,
    input logic                      [                        1:0][     31:0]       tau_word_i,
    input logic                      [ dtau_pkg::NumExchLanes-1:0][Pairs-1:0][31:0] lane_tau_i,
    input logic                      [ dtau_pkg::NumExchLanes-1:0]                  lane_used_i,
    input logic                                                                     pair_valid_o,
    input logic                      [                       31:0]                  lead_o,
    input logic                      [                       31:0]                  sub_o,
    input logic                      [dtau_pkg::PairCountBits-1:0]                  count_o,
    input logic                      [      dtau_pkg::Dr2Bits-1:0]                  dr2_o
);

  import dtau_pkg::*;

  localparam int unsigned LastWord = 7 + Pairs - 1;  // R + 52 + Pairs - 1
  localparam int unsigned ResultDelay = 14;  // R + 59

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // WORDS AS SAMPLED
  // The own set is taken once the last pair is in, before the next crossing
  // sends its own taus, and moves on at the last lane word with the rule of
  // the held bank.
  logic            [      LastWord:1]                  start_q;
  logic            [       Pairs-1:0][      1:0][31:0] own_pair_q;
  logic            [      NumOut-1:0][     31:0]       own_set_q;
  logic            [      NumOut-1:0][     31:0]       own_q;
  logic            [NumExchLanes-1:0][Pairs-1:0][31:0] lane_q;
  dtau_pair_rule_t                                     rule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[LastWord-1:1], xing_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Pairs; k++) begin
      if (start_q[1+k]) own_pair_q[k] <= tau_word_i;
    end
    if (start_q[Pairs+1]) begin
      for (int rank = 0; rank < NumOut; rank++) begin
        own_set_q[rank] <= own_pair_q[rank%Pairs][rank/Pairs];
      end
    end
    if (start_q[LastWord]) begin
      own_q  <= own_set_q;
      lane_q <= lane_tau_i;
      rule_q <= rule_i[bank_i];
    end
  end

  // REFERENCE
  logic [PairCountBits-1:0] count_ref;
  logic [             31:0] lead_ref;
  logic [             31:0] sub_ref;
  logic [      Dr2Bits-1:0] dr2_ref;
  logic                     chosen_found;
  logic                     chosen_beaten;

  dtau_ditau_ref #(
      .Cfg(Cfg)
  ) u_ref (
      .own_i   (own_q),
      .lane_i  (lane_q),
      .used_i  (lane_used_i),
      .rule_i  (rule_q),
      .lead_i  (lead_o),
      .sub_i   (sub_o),
      .dr2_i   (dr2_o),
      .count_o (count_ref),
      .lead_o  (lead_ref),
      .sub_o   (sub_ref),
      .dr2_o   (dr2_ref),
      .found_o (chosen_found),
      .beaten_o(chosen_beaten)
  );

  // PROPERTIES
  ditau_on_time :
  assert property (xing_start_i |-> ##ResultDelay pair_valid_o);

  ditau_only_on_time :
  assert property (pair_valid_o |-> $past(xing_start_i, ResultDelay));

  ditau_count_of_pairs :
  assert property (xing_start_i |-> ##ResultDelay count_o == count_ref);

  ditau_best_qualifies :
  assert property (xing_start_i |-> ##ResultDelay count_o == '0 || chosen_found);

  ditau_none_above_best :
  assert property (xing_start_i |-> ##ResultDelay count_o == '0 || !chosen_beaten);

  ditau_best_as_ranked :
  assert property (xing_start_i |-> ##ResultDelay
                   lead_o == lead_ref && sub_o == sub_ref && dr2_o == dr2_ref);

endmodule
