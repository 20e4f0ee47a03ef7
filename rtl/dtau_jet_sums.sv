// HT, missing HT and HT count of the sent jets of a crossing.
module dtau_jet_sums #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned PairBits = $clog2(Pairs)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic jet_valid_i,  // pair k at R + JetWordOut + k
    input logic [PairBits-1:0] jet_index_i,
    input logic [1:0][31:0] jet_word_i,  // ranks k and k + Pairs
    input logic bank_i,  // sampled with every pair
    input logic [1:0][dtau_pkg::HtThrBits-1:0] ht_thr_i,
    input dtau_pkg::dtau_coef_t [1:0][dtau_pkg::MaxCoreRows-1:0] coef_i,
    output logic sums_valid_o,
    output dtau_pkg::dtau_jet_sums_t sums_o
);

  import dtau_pkg::*;

  localparam int unsigned NumOut = Cfg.NumOut;
  localparam int unsigned HalfBits = CoefBits / 2;  // coefficient byte
  localparam int unsigned PartBits = JetCalEtBits + HalfBits;  // ET times one byte, exact
  localparam int unsigned PartSumBits = PartBits + $clog2(NumOut);
  localparam int unsigned RoundLsb = CoefFracBits - HalfBits;  // integer part of a byte sum
  localparam int unsigned ShowDelay = JetSumsOut - JetWordOut - 1;  // pair 0 in to the output load
  localparam int unsigned LastRead = JetWordOut + Pairs;  // HT_THR of the last pair
  localparam int unsigned CountBits = $clog2(NumOut + 1);

  // PAIR SCHEDULE
  // Bit 0 of each shift register marks the product stage and bit 1 the
  // accumulator stage. The last bit of first_q loads the outputs at R + 54.
  logic                 first_in;
  logic [ShowDelay-1:0] first_q;
  logic [          1:0] valid_q;

  assign first_in = jet_valid_i && jet_index_i == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      valid_q <= '0;
    end else begin
      first_q <= {first_q[ShowDelay-2:0], first_in};
      valid_q <= {valid_q[0], jet_valid_i};
    end
  end

  // JET WORDS AND COEFFICIENTS
  // The ET field leaves the saturating add of the jet path in this cycle,
  // so it is registered as it stands. The phi field comes from a register.
  // Every byte multiplier below takes its own kept copy of the ET register.
  logic [         1:0]                   jet_q;
  logic [         1:0][JetCalEtBits-1:0] et_q;
  logic [CoefBits-1:0]                   coef_q [2][2];  // jet, then cos and sin
  logic                                  bank_q;

  always_ff @(posedge clk_i) begin
    for (int link = 0; link < 2; link++) begin
      dtau_coef_t coef;
      coef = coef_i[bank_i][jet_word_i[link][JetWordPhiLsb+:PhiIdxBits]];
      jet_q[link]     <= jet_word_i[link][CandValidBit];
      et_q[link]      <= jet_word_i[link][JetWordEtLsb+:JetCalEtBits];
      coef_q[link][0] <= coef.cos;
      coef_q[link][1] <= coef.sin;
    end
    bank_q <= bank_i;
  end

  // PRODUCTS AND THRESHOLD
  // Each coefficient is multiplied in two bytes, the low one unsigned and
  // the high one signed, from kept copies of the ET, and the byte products
  // are summed apart until the rounding, because a whole 13 x 16 product
  // did not meet the clock.
  //
  // The products of a jet at or below HT_THR are cleared in the next stage
  // from kept copies of the enter bit. A clear at the product register was
  // moved by synthesis to the multiplier inputs, behind the compare.
  logic        [         1:0]                   enter;
  logic        [         1:0]                   enter_q;
  logic        [         1:0][JetCalEtBits-1:0] et_product_q;
  logic        [PartBits-1:0]                   low_q        [2][2];
  logic signed [PartBits-1:0]                   high_q       [2][2];
  logic        [         1:0]                   sent_q;

  for (genvar link = 0; link < 2; link++) begin : gen_jet
    for (genvar axis = 0; axis < 2; axis++) begin : gen_axis
      (* keep *) logic [JetCalEtBits-1:0] low_et_q;
      (* keep *) logic [JetCalEtBits-1:0] high_et_q;

      logic        [    HalfBits-1:0] low_coef;
      logic signed [    HalfBits-1:0] high_coef;
      logic        [    PartBits-1:0] low_product_q;
      logic signed [    PartBits-1:0] high_product_q;

      assign low_coef  = coef_q[link][axis][HalfBits-1:0];
      assign high_coef = coef_q[link][axis][CoefBits-1:HalfBits];

      always_ff @(posedge clk_i) begin
        low_et_q       <= jet_word_i[link][JetWordEtLsb+:JetCalEtBits];
        high_et_q      <= jet_word_i[link][JetWordEtLsb+:JetCalEtBits];
        low_product_q  <= low_et_q * low_coef;
        high_product_q <= $signed({1'b0, high_et_q}) * high_coef;
      end

      assign low_q[link][axis]  = low_product_q;
      assign high_q[link][axis] = high_product_q;
    end
  end

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      enter[link] = jet_q[link] && et_q[link] > ht_thr_i[bank_q];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int link = 0; link < 2; link++) begin
      enter_q[link]      <= enter[link];
      et_product_q[link] <= et_q[link];
      sent_q[link]       <= jet_q[link];
    end
  end

  // ACCUMULATION
  // Pair 0 loads the sums, so nothing is cleared between crossings.
  logic        [  SumEtBits-1:0] ht_q;
  logic        [PartSumBits-1:0] low_sum_q [2];  // cos and sin
  logic signed [PartSumBits-1:0] high_sum_q[2];
  logic        [HtCountBits-1:0] count_q;

  for (genvar axis = 0; axis < 2; axis++) begin : gen_axis
    logic [PartSumBits-1:0] low_part [2];
    logic [PartSumBits-1:0] high_part[2];

    for (genvar link = 0; link < 2; link++) begin : gen_link
      (* keep *) logic low_enter_q;
      (* keep *) logic high_enter_q;

      always_ff @(posedge clk_i) begin
        low_enter_q  <= enter[link];
        high_enter_q <= enter[link];
      end

      assign low_part[link]  = low_enter_q ? PartSumBits'(low_q[link][axis]) : '0;
      assign high_part[link] = high_enter_q ? PartSumBits'(high_q[link][axis]) : '0;
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        low_sum_q[axis]  <= (first_q[1] ? '0 : low_sum_q[axis]) + low_part[0] + low_part[1];
        high_sum_q[axis] <= (first_q[1] ? '0 : high_sum_q[axis]) + high_part[0] + high_part[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      ht_q <= (first_q[1] ? '0 : ht_q) + SumEtBits'(enter_q[0] ? et_product_q[0] : '0)
          + SumEtBits'(enter_q[1] ? et_product_q[1] : '0);
      count_q <= (first_q[1] ? '0 : count_q) + HtCountBits'(enter_q[0]) + HtCountBits'(enter_q[1]);
    end
  end

  // ROUNDING AND OUTPUT
  // upper is (sum + half) / 2^8 with the low byte of the sum dropped, so its
  // bits from RoundLsb up are the sum rounded half up. A negative sum exactly
  // half way must round down instead, so it takes the second adder, whose
  // result is one unit lower.
  function automatic logic signed [SumVecBits-1:0] round_sum(logic [PartSumBits-1:0] low,
                                                             logic signed [PartSumBits-1:0] high);
    logic signed [PartSumBits-1:0] carry;
    logic signed [PartSumBits-1:0] upper;
    logic signed [PartSumBits-1:0] upper_less;
    logic                          negative_tie;
    carry = $signed(PartSumBits'(low >> HalfBits));
    upper = high + carry + $signed(PartSumBits'(1 << (RoundLsb - 1)));
    upper_less = high + carry - $signed(PartSumBits'(1 << (RoundLsb - 1)));
    negative_tie = upper[RoundLsb-1:0] == '0 && low[HalfBits-1:0] == '0 &&
        (upper[PartSumBits-1] || upper[PartSumBits-1:RoundLsb] == '0);
    return SumVecBits'((negative_tie ? upper_less : upper) >>> RoundLsb);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_o <= 1'b0;
    end else begin
      sums_valid_o <= first_q[ShowDelay-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_q[ShowDelay-1]) begin
      sums_o.ht       <= ht_q;
      sums_o.mhtx     <= round_sum(low_sum_q[0], high_sum_q[0]);
      sums_o.mhty     <= round_sum(low_sum_q[1], high_sum_q[1]);
      sums_o.ht_count <= count_q;
    end
  end

  // ASSERTIONS
  if (ShowDelay < Pairs + 2) begin : gen_schedule_check
    $error("dtau_jet_sums: the last pair is not summed before the outputs load");
  end

  if (LastRead > LastConfigRead) begin : gen_last_read_check
    $error("dtau_jet_sums: HT_THR read after the last configuration read");
  end

  // Sums of every sent jet, for the bounds of HT and its count
  logic [SumEtBits-1:0] et_total_q;
  logic [CountBits-1:0] sent_total_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      et_total_q <= (first_q[1] ? '0 : et_total_q) + SumEtBits'(sent_q[0] ? et_product_q[0] : '0)
          + SumEtBits'(sent_q[1] ? et_product_q[1] : '0);
      sent_total_q <= (first_q[1] ? '0 : sent_total_q) + CountBits'(sent_q[0])
          + CountBits'(sent_q[1]);
    end
  end

  // Lint takes the reset in the disable clauses for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   jet_valid_i && 32'(jet_index_i) != Pairs - 1 |=> jet_valid_i &&
                   jet_index_i == $past(
      jet_index_i
  ) + 1'b1)
  else $error("dtau_jet_sums: jet pairs not in order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   jet_valid_i && jet_index_i != '0 |-> $past(
      jet_valid_i
  ))
  else $error("dtau_jet_sums: jet pair without pair 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   jet_valid_i |-> 32'(jet_index_i) < Pairs && !$isunknown(
      {bank_i, jet_word_i}
  ))
  else $error("dtau_jet_sums: unknown jet pair");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   first_in |-> ##(JetSumsOut - JetWordOut) sums_valid_o)
  else $error("dtau_jet_sums: sums missed their cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_o |-> $past(
      first_in, JetSumsOut - JetWordOut
  ))
  else $error("dtau_jet_sums: sums without a crossing");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   first_in |-> ##(LastRead - JetWordOut) valid_q[0] ##1 !valid_q[0])
  else $error("dtau_jet_sums: HT_THR read after the last jet pair");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   first_q[ShowDelay-1] |-> 32'(count_q) <= 32'(sent_total_q) &&
                   ht_q <= et_total_q && 32'(sent_total_q) <= NumOut)
  else $error("dtau_jet_sums: HT or its count above the sent jets");
  /* verilator lint_on SYNCASYNCNET */

endmodule
