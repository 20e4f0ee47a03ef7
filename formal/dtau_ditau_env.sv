module dtau_ditau_env #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input logic                                                                    clk_i,
    input logic                                                                    rst_ni,
    input logic                                                                    xing_start_i,
    input dtau_pkg::dtau_tag_t                                                     xing_tag_i,
    input dtau_pkg::dtau_pair_rule_t [                       1:0]                  rule_i,
    input logic                                                                    tau_valid_i,
    input logic                      [              PairBits-1:0]                  tau_index_i,
    input logic                      [                       1:0][     31:0]       tau_word_i,
    input logic                      [dtau_pkg::NumExchLanes-1:0][Pairs-1:0][31:0] lane_tau_i
);

  import dtau_pkg::*;

  localparam int unsigned LaneWordFirst = 7;  // R + 52
  localparam int unsigned LaneWordHeld = 9;  // cycles after the first
  localparam int unsigned LastRuleRead = LaneWordFirst + Pairs - 1;
  localparam int unsigned History = LaneWordFirst + Pairs + LaneWordHeld;

  // The bank register below serves one crossing only while its last rule
  // read comes before the next start, which holds in the reduced build.
  if (LastRuleRead >= CyclesPerBx) begin : gen_bank_check
    $error("dtau_ditau_env: rule read after the next crossing start");
  end

  // Bit d is high d cycles after a crossing start.
  logic [History:1] start_q;
  logic             bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[History-1:1], xing_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (xing_start_i) bank_q <= xing_tag_i.bank;
  end

  // CROSSING SPACING
  always_comb begin
    if (!rst_ni) begin
      no_start_in_reset : assume (!xing_start_i);
    end else if (xing_start_i) begin
      crossings_spaced : assume (start_q[CyclesPerBx-1:1] == '0);
    end
  end

  // OWN TAUS
  // Pair k comes k + 1 cycles after the start, and only then.
  always_comb begin
    logic                due;
    logic [PairBits-1:0] index;
    due   = 1'b0;
    index = '0;
    for (int k = 0; k < Pairs; k++) begin
      if (start_q[1+k]) begin
        due   = 1'b1;
        index = PairBits'(k);
      end
    end
    if (rst_ni) begin
      own_pair_on_time : assume (tau_valid_i == due && (!due || tau_index_i == index));
    end
  end

  // The sorter sends valid own taus in key order. Pair k holds ranks k and
  // k + Pairs, so the order is checked on the whole set with the last pair.
  logic [ Pairs-1:0][ 1:0][31:0] own_pair_q;
  logic [NumOut-1:0][31:0]       own;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Pairs; k++) begin
      if (start_q[1+k]) own_pair_q[k] <= tau_word_i;
    end
  end

  always_comb begin
    for (int rank = 0; rank < NumOut; rank++) begin
      own[rank] = own_pair_q[rank%Pairs][rank/Pairs];
      if (rank % Pairs == Pairs - 1) own[rank] = tau_word_i[rank/Pairs];
    end
  end

  function automatic bit key_above(logic [31:0] first, logic [31:0] second);
    if (first[30:19] != second[30:19]) return first[30:19] > second[30:19];
    if (first[13:11] != second[13:11]) return first[13:11] < second[13:11];
    return first[18:14] < second[18:14];
  endfunction

  always_comb begin
    bit ordered;
    ordered = 1'b1;
    for (int first = 0; first < NumOut; first++) begin
      for (int second = first + 1; second < NumOut; second++) begin
        if (own[first][31] && own[second][31] && !key_above(own[first], own[second])) begin
          ordered = 1'b0;
        end
      end
    end
    if (rst_ni && start_q[Pairs]) begin
      own_in_key_order : assume (ordered);
    end
  end

  // LANE WORDS AND RULE
  // A lane shows word k from R + 52 + k to R + 61 + k. The commit hold keeps
  // the rule of the crossing's bank from the start to its last read.
  logic            [NumExchLanes-1:0][Pairs-1:0][31:0] lane_tau_q;
  dtau_pair_rule_t                                     rule_q;

  always_ff @(posedge clk_i) begin
    lane_tau_q <= lane_tau_i;
    rule_q     <= rule_i[bank_q];
  end

  always_comb begin
    bit held;
    held = 1'b1;
    for (int k = 0; k < Pairs; k++) begin
      for (int lane = 0; lane < NumExchLanes; lane++) begin
        if (start_q[LaneWordFirst+k+1+:LaneWordHeld] != '0 &&
            lane_tau_i[lane][k] != lane_tau_q[lane][k]) begin
          held = 1'b0;
        end
      end
    end
    if (rst_ni) begin
      lane_words_held : assume (held);
      if (start_q[LastRuleRead:1] != '0 && !start_q[1]) begin
        rule_held : assume (rule_i[bank_q] == rule_q);
      end
    end
  end

endmodule
