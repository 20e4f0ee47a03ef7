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
  localparam int unsigned ProductBits = JetCalEtBits + CoefBits;
  localparam int unsigned AccBits = ProductBits + $clog2(NumOut);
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
  logic        [         1:0]                   jet_q;
  logic        [         1:0][JetCalEtBits-1:0] et_q;
  logic signed [CoefBits-1:0]                   cos_coef_q[2];
  logic signed [CoefBits-1:0]                   sin_coef_q[2];
  logic                                         bank_q;

  always_ff @(posedge clk_i) begin
    for (int link = 0; link < 2; link++) begin
      dtau_coef_t coef;
      coef = coef_i[bank_i][jet_word_i[link][JetWordPhiLsb+:PhiIdxBits]];
      jet_q[link]      <= jet_word_i[link][CandValidBit];
      et_q[link]       <= jet_word_i[link][JetWordEtLsb+:JetCalEtBits];
      cos_coef_q[link] <= coef.cos;
      sin_coef_q[link] <= coef.sin;
    end
    bank_q <= bank_i;
  end

  // PRODUCTS AND THRESHOLD
  // The products of a jet at or below HT_THR are cleared as they are
  // registered. The compare runs beside the multiply, and gating in the next
  // stage put a select with a fan-out of 72 in front of its three-input add.
  logic        [            1:0]                   enter;
  logic        [            1:0][JetCalEtBits-1:0] enter_et;
  logic        [            1:0]                   enter_q;
  logic        [            1:0][JetCalEtBits-1:0] enter_et_q;
  logic signed [ProductBits-1:0]                   cos_product[2];
  logic signed [ProductBits-1:0]                   sin_product[2];
  logic signed [ProductBits-1:0]                   cos_q      [2];
  logic signed [ProductBits-1:0]                   sin_q      [2];
  logic        [            1:0]                   sent_q;
  logic        [            1:0][JetCalEtBits-1:0] sent_et_q;

  always_comb begin
    for (int link = 0; link < 2; link++) begin
      cos_product[link] = $signed({1'b0, et_q[link]}) * cos_coef_q[link];
      sin_product[link] = $signed({1'b0, et_q[link]}) * sin_coef_q[link];
      enter[link]       = jet_q[link] && et_q[link] > ht_thr_i[bank_q];
      enter_et[link]    = enter[link] ? et_q[link] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int link = 0; link < 2; link++) begin
      cos_q[link]      <= enter[link] ? cos_product[link] : '0;
      sin_q[link]      <= enter[link] ? sin_product[link] : '0;
      enter_q[link]    <= enter[link];
      enter_et_q[link] <= enter_et[link];
      sent_q[link]     <= jet_q[link];
      sent_et_q[link]  <= et_q[link];
    end
  end

  // ACCUMULATION
  // Pair 0 loads the sums, so nothing is cleared between crossings.
  logic        [  SumEtBits-1:0] ht_q;
  logic signed [    AccBits-1:0] mhtx_q;
  logic signed [    AccBits-1:0] mhty_q;
  logic        [HtCountBits-1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      ht_q <= (first_q[1] ? '0 : ht_q) + SumEtBits'(enter_et_q[0]) + SumEtBits'(enter_et_q[1]);
      mhtx_q <= (first_q[1] ? '0 : mhtx_q) + AccBits'(cos_q[0]) + AccBits'(cos_q[1]);
      mhty_q <= (first_q[1] ? '0 : mhty_q) + AccBits'(sin_q[0]) + AccBits'(sin_q[1]);
      count_q <= (first_q[1] ? '0 : count_q) + HtCountBits'(enter_q[0]) + HtCountBits'(enter_q[1]);
    end
  end

  // ROUNDING AND OUTPUT
  // Nearest, ties away from zero: a negative sum takes one less than half
  // before the arithmetic shift.
  function automatic logic signed [SumVecBits-1:0] round_sum(logic signed [AccBits-1:0] value);
    logic signed [AccBits-1:0] biased;
    logic                      negative;
    negative = value[AccBits-1];
    biased   = value + $signed(AccBits'({!negative, {(CoefFracBits - 1) {negative}}}));
    return SumVecBits'(biased >>> CoefFracBits);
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
      sums_o.mhtx     <= round_sum(mhtx_q);
      sums_o.mhty     <= round_sum(mhty_q);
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
      et_total_q <= (first_q[1] ? '0 : et_total_q)
          + SumEtBits'(sent_q[0] ? sent_et_q[0] : '0) + SumEtBits'(sent_q[1] ? sent_et_q[1] : '0);
      sent_total_q <= (first_q[1] ? '0 : sent_total_q) + CountBits'(sent_q[0]) + CountBits'(sent_q[1]);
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
