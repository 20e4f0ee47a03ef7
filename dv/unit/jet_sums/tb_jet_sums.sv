module tb_jet_sums;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int NumOut = Cfg.NumOut;
  localparam int Pairs = NumOut / 2;
  localparam int PairBits = $clog2(Pairs);
  localparam int CoreRows = core_rows(Cfg);
  localparam int ShowCycles = JetSumsOut - JetWordOut;  // pair 0 in to the strobe
  localparam int HoldCycles = CyclesPerBx - 1;
  localparam int Crossings = 400;
  localparam int CoefPlusOne = 'h4000;
  localparam int CoefMinusOne = 'hC000;
  localparam int CoefMinusTwo = 'h8000;
  localparam int CoefMax = 'h7FFF;
  localparam int CoefHalf = 'h2000;
  localparam int CoefLowByte = 'h80;  // pairs with CoefHalf - CoefLowByte to a tie across the bytes
  localparam string DumpName = "jet_sums.txt";

  // DUT
  logic                                           clk = 1'b0;
  logic                                           rst_n;
  logic                                           jet_valid;
  logic           [PairBits-1:0]                  jet_index;
  logic           [         1:0][           31:0] jet_word;
  logic                                           bank;
  logic           [         1:0][  HtThrBits-1:0] ht_thr;
  dtau_coef_t     [         1:0][MaxCoreRows-1:0] coef;
  logic                                           sums_valid;
  dtau_jet_sums_t                                 sums;

  always #5 clk = ~clk;

  dtau_jet_sums #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .jet_valid_i (jet_valid),
      .jet_index_i (jet_index),
      .jet_word_i  (jet_word),
      .bank_i      (bank),
      .ht_thr_i    (ht_thr),
      .coef_i      (coef),
      .sums_valid_o(sums_valid),
      .sums_o      (sums)
  );

  // BOOKKEEPING
  int             cycle = 0;
  int             driven = 0;
  int             strobes = 0;
  int             hold_left = 0;
  dtau_jet_sums_t shown;

  `include "unit_dump.svh"

  // The sums must stay as shown for the rest of the crossing slot.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if ($isunknown(sums_valid)) fail("sums_valid_o unknown");
      if (jet_valid && jet_index == '0) $fdisplay(dump, "P %0d", cycle);
      if (hold_left > 0) begin
        if (sums !== shown) fail("sums changed inside their ten cycles");
        if (sums_valid) fail("strobe inside the ten cycles of the last one");
        hold_left <= hold_left - 1;
      end
      if (sums_valid) begin
        logic signed [SumVecBits-1:0] mhtx;
        logic signed [SumVecBits-1:0] mhty;
        mhtx = sums.mhtx;
        mhty = sums.mhty;
        if ($isunknown(sums)) fail("sums unknown in the strobe cycle");
        $fdisplay(dump, "S %0d %0d %0d %0d %0d", cycle, sums.ht, mhtx, mhty, sums.ht_count);
        shown <= sums;
        hold_left <= HoldCycles;
        strobes++;
      end
    end
  end

  // CONFIGURATION
  function automatic logic [CoefBits-1:0] random_coef();
    case ($urandom_range(
        9
    ))
      0: return CoefBits'(CoefPlusOne);
      1: return CoefBits'(CoefMinusOne);
      2: return CoefBits'(CoefMinusTwo);
      3: return CoefBits'(CoefMax);
      4: return '0;
      default: return CoefBits'($urandom);
    endcase
  endfunction

  function automatic logic [HtThrBits-1:0] random_thr();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return HtThrBits'(JetCalEtMax);
      2: return HtThrBits'($urandom_range(200));
      default: return HtThrBits'($urandom);
    endcase
  endfunction

  function automatic void randomize_bank(int which);
    ht_thr[which] = random_thr();
    for (int row = 0; row < MaxCoreRows; row++) begin
      coef[which][row].cos = random_coef();
      coef[which][row].sin = random_coef();
    end
  endfunction

  function automatic void set_rows(int which, int values[$]);
    for (int row = 0; row < MaxCoreRows; row++) begin
      coef[which][row].cos = CoefBits'(values[$urandom_range(values.size()-1)]);
      coef[which][row].sin = CoefBits'(values[$urandom_range(values.size()-1)]);
    end
  endfunction

  // CROSSING PLANS
  typedef enum int {
    KindEmpty,
    KindThreshold,
    KindUnitCoef,
    KindTies,
    KindMax,
    KindRandom
  } kind_e;

  typedef struct {
    bit valid;
    int et;
    int phi;
  } plan_jet_t;

  plan_jet_t plan[NumOut];

  // Sent jets fill the ranks from 0, as the jet sort gives them.
  function automatic void place(int count, int low, int high);
    foreach (plan[rank]) plan[rank] = '{valid: 1'b0, et: 0, phi: 0};
    for (int rank = 0; rank < count; rank++) begin
      plan[rank] = '{
          valid: 1'b1,
          et: $urandom_range(high, low),
          phi: $urandom_range(CoreRows - 1)
      };
    end
  endfunction

  function automatic void make_plan(kind_e kind, int which);
    int thr;
    int values[$];
    case (kind)
      KindEmpty: place(0, 0, 0);
      KindThreshold: begin
        thr = $urandom_range(JetCalEtMax - 1);
        ht_thr[which] = HtThrBits'(thr);
        place($urandom_range(NumOut, 2), 0, JetCalEtMax);
        foreach (plan[rank]) begin
          if (plan[rank].valid) plan[rank].et = thr + ((rank % 2 == 0) ? 0 : 1);
        end
      end
      KindUnitCoef: begin
        values = {CoefPlusOne, CoefMinusOne, 0, CoefMinusTwo};
        set_rows(which, values);
        place($urandom_range(NumOut), 0, JetCalEtMax);
      end
      KindTies: begin
        ht_thr[which] = '0;
        values = {
          CoefHalf,
          -CoefHalf,
          CoefHalf - 1,
          1 - CoefHalf,
          CoefPlusOne,
          3 * CoefHalf,
          -3 * CoefHalf,
          CoefHalf - CoefLowByte,
          CoefLowByte,
          CoefLowByte - CoefHalf,
          -CoefLowByte
        };
        set_rows(which, values);
        place($urandom_range(1) ? 1 : $urandom_range(NumOut, 2), 1, 3);
      end
      KindMax: begin
        ht_thr[which] = HtThrBits'($urandom_range(1) ? 0 : JetCalEtMax - 1);
        values = {CoefMinusTwo, CoefMax, CoefMinusOne};
        set_rows(which, values);
        place(NumOut, JetCalEtMax, JetCalEtMax);
      end
      default:   place($urandom_range(NumOut), 0, JetCalEtMax);
    endcase
  endfunction

  function automatic logic [31:0] jet_word_of(plan_jet_t jet, bit noise);
    logic [31:0] word = '0;
    if (!jet.valid) begin
      if (noise) word = $urandom & ~(32'(1) << CandValidBit);
      return word;
    end
    word[CandValidBit] = 1'b1;
    word[JetWordEtLsb+:JetCalEtBits] = JetCalEtBits'(jet.et);
    word[JetWordEtaLsb+:EtaIdxBits] = EtaIdxBits'($urandom);
    word[JetWordPhiLsb+:PhiIdxBits] = PhiIdxBits'(jet.phi);
    word[JetQLutBit] = 1'($urandom);
    word[JetQWindowBit] = 1'($urandom);
    return word;
  endfunction

  function automatic void dump_crossing(kind_e kind, int which);
    $fdisplay(dump, "X %0d %0d %0d", kind, which, ht_thr[which]);
    for (int row = 0; row < MaxCoreRows; row++) begin
      logic signed [CoefBits-1:0] cos;
      logic signed [CoefBits-1:0] sin;
      cos = coef[which][row].cos;
      sin = coef[which][row].sin;
      $fdisplay(dump, "C %0d %0d %0d", row, cos, sin);
    end
    foreach (plan[rank]) begin
      if (plan[rank].valid) $fdisplay(dump, "J %0d %0d %0d", rank, plan[rank].et, plan[rank].phi);
    end
  endfunction

  // One crossing slot of ten cycles. The configuration is changed either
  // just before the first read of the crossing or just after its last read
  // of HT_THR, so a read one cycle early or late uses the wrong value.
  task automatic drive_crossing(kind_e kind, int which);
    bit noise = ($urandom_range(1) == 1);
    bit change_late = ($urandom_range(1) == 1);
    @(negedge clk);
    if ($urandom_range(1)) randomize_bank(!which);
    if (!change_late || kind != KindRandom) randomize_bank(which);
    make_plan(kind, which);
    dump_crossing(kind, which);
    driven++;

    for (int phase = 0; phase < CyclesPerBx; phase++) begin
      if (phase > 0) @(negedge clk);
      jet_valid = (phase < Pairs);
      jet_index = PairBits'(phase);
      bank = 1'(which);
      jet_word = '0;
      if (phase < Pairs) begin
        jet_word[0] = jet_word_of(plan[phase], noise);
        jet_word[1] = jet_word_of(plan[phase+Pairs], noise);
      end else begin
        jet_index = PairBits'($urandom);
        bank = 1'($urandom);
        if (noise) jet_word = {$urandom, $urandom};
      end
      if (phase == Pairs + 1) begin
        randomize_bank(which);
        if ($urandom_range(1)) randomize_bank(!which);
      end
    end
  endtask

  task automatic idle_slot();
    repeat (CyclesPerBx) begin
      @(negedge clk);
      jet_valid = 1'b0;
      jet_word  = '0;
    end
  endtask

  // MAIN
  initial begin
    open_dump(DumpName);

    rst_n = 1'b0;
    jet_valid = 1'b0;
    jet_index = '0;
    jet_word = '0;
    bank = 1'b0;
    randomize_bank(0);
    randomize_bank(1);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Directed kinds in both banks, back to back
    for (int kind = KindEmpty; kind <= KindRandom; kind++) begin
      for (int index = 0; index < ((kind == KindTies) ? 24 : 6); index++) begin
        drive_crossing(kind_e'(kind), index % 2);
      end
    end
    idle_slot();

    // Random kinds and banks, now and then a gap
    for (int index = 0; index < Crossings; index++) begin
      if ($urandom_range(7) == 0) idle_slot();
      drive_crossing(kind_e'($urandom_range(KindRandom)), $urandom_range(1));
    end
    repeat (3) idle_slot();

    if (strobes != driven) fail($sformatf("%0d crossings driven, %0d strobes", driven, strobes));
    $display("tb_jet_sums: %0d crossings driven", driven);
    end_test("jet_sums");
  end

endmodule
