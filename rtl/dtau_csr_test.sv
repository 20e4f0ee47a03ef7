// Link test registers and the PRBS checker status windows of the register block.
module dtau_csr_test
  import dtau_pkg::*;
  import dtau_csr_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned RegBits = 32,
    localparam int unsigned IndexBits = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic write_i,  // accepted write to one of the five link test registers
    input logic [2:0] write_word_i,  // register index from LINK_TEST0 on
    // verilator lint_off UNUSEDSIGNAL
    // Reserved bits of the test registers are dropped.
    input logic [WordBits-1:0] write_data_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic clear_i,  // write to a PRBS_STATUS window, in its handshake cycle
    input logic exch_clear_i,  // the same for EXCH_PRBS_STATUS
    input logic [IndexBits-1:0] clear_lane_i,
    input logic read_i,  // AR handshake
    input sel_e read_sel_i,
    input logic [IndexBits-1:0] read_index_i,  // register index or lane
    input logic [1:0] read_word_i,  // status word of a checker
    input dtau_prbs_status_t [Cfg.NumLinks-1:0] prbs_status_i,
    input dtau_prbs_status_t [NumExchLanes-1:0] exch_prbs_status_i,
    output logic [RegBits-1:0] read_value_o,
    output logic [Cfg.NumLinks-1:0] link_test_o,
    output logic [NumExchLanes-1:0] exch_test_o,
    output logic [NumTxLinks-1:0] out_test_o,
    output logic [NumTxLinks-1:0] out_inject_o,
    output logic [Cfg.NumLinks-1:0] prbs_clear_o,
    output logic [NumExchLanes-1:0] exch_prbs_clear_o
);

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------

  localparam logic [2:0] LinkTest0Word = RegLinkTest0[4:2];
  localparam logic [2:0] LinkTest1Word = RegLinkTest1[4:2];
  localparam logic [2:0] ExchTestWord = RegExchTest[4:2];
  localparam logic [2:0] OutTestWord = RegOutTest[4:2];
  localparam logic [2:0] InjectWord = RegOutTestInject[4:2];

  localparam logic [1:0] StateWord = 2'd0;
  localparam logic [1:0] ErrorsWord = 2'd1;
  localparam logic [1:0] WordsLoWord = 2'd2;
  localparam logic [1:0] WordsHiWord = 2'd3;

  localparam int unsigned StateBits = $bits(dtau_prbs_state_e);
  localparam int unsigned LossesLsb = 8;  // STATE word
  localparam int unsigned HoldBits = PrbsWordCountBits - RegBits;

  // Input lane checkers first, then the exchange lanes
  localparam int unsigned NumCheckers = Cfg.NumLinks + NumExchLanes;

  // ---------------------------------------------------------------------------
  // TEST BITS AND INJECT PULSE
  // ---------------------------------------------------------------------------

  logic [Cfg.NumLinks-1:0] link_test_q;
  logic [NumExchLanes-1:0] exch_test_q;
  logic [  NumTxLinks-1:0] out_test_q;
  logic [  NumTxLinks-1:0] inject_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_test_q <= '0;
      exch_test_q <= '0;
      out_test_q  <= '0;
      inject_q    <= '0;
    end else begin
      for (int unsigned lane = 0; lane < Cfg.NumLinks; lane++) begin
        if (write_i && write_word_i == (lane < RegBits ? LinkTest0Word : LinkTest1Word)) begin
          link_test_q[lane] <= write_data_i[lane%RegBits];
        end
      end
      if (write_i && write_word_i == ExchTestWord) exch_test_q <= write_data_i[NumExchLanes-1:0];
      if (write_i && write_word_i == OutTestWord) out_test_q <= write_data_i[NumTxLinks-1:0];
      inject_q <= write_i && write_word_i == InjectWord ? write_data_i[NumTxLinks-1:0] : '0;
    end
  end

  assign link_test_o  = link_test_q;
  assign exch_test_o  = exch_test_q;
  assign out_test_o   = out_test_q;
  assign out_inject_o = inject_q;

  // ---------------------------------------------------------------------------
  // STATUS CLEARS
  // ---------------------------------------------------------------------------

  for (genvar lane = 0; lane < Cfg.NumLinks; lane++) begin : gen_clear
    assign prbs_clear_o[lane] = clear_i && clear_lane_i == IndexBits'(lane);
  end

  for (genvar lane = 0; lane < NumExchLanes; lane++) begin : gen_exch_clear
    assign exch_prbs_clear_o[lane] = exch_clear_i && clear_lane_i == IndexBits'(lane);
  end

  // ---------------------------------------------------------------------------
  // CHECKER READ AND HOLDING REGISTERS
  // ---------------------------------------------------------------------------

  dtau_prbs_status_t [NumCheckers-1:0] status;
  logic [NumCheckers-1:0] picked;  // one-hot checker of the read
  logic [NumCheckers-1:0][HoldBits-1:0] hold_q;

  assign status = {exch_prbs_status_i, prbs_status_i};

  for (genvar c = 0; c < NumCheckers; c++) begin : gen_pick
    if (c < Cfg.NumLinks) begin : gen_lane
      assign picked[c] = read_sel_i == SelPrbsStatus && read_index_i == IndexBits'(c);
    end else begin : gen_exch_lane
      assign picked[c] = read_sel_i == SelExchPrbsStatus &&
          read_index_i == IndexBits'(c - Cfg.NumLinks);
    end
  end

  // WORDS_HI returns W [47:32] as it was when WORDS_LO was read. A clear
  // leaves it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (read_i && read_word_i == WordsLoWord) begin
      for (int unsigned c = 0; c < NumCheckers; c++) begin
        if (picked[c]) hold_q[c] <= status[c].words[PrbsWordCountBits-1:RegBits];
      end
    end
  end

  // The read is an AND-OR over the checkers, selected by the decode that was
  // registered in the cycle before the AR handshake.
  logic [    StateBits-1:0] picked_state;
  logic [ PrbsLossBits-1:0] picked_losses;
  logic [PrbsErrorBits-1:0] picked_errors;
  logic [      RegBits-1:0] picked_words;
  logic [     HoldBits-1:0] picked_hold;

  always_comb begin
    picked_state  = '0;
    picked_losses = '0;
    picked_errors = '0;
    picked_words  = '0;
    picked_hold   = '0;
    for (int unsigned c = 0; c < NumCheckers; c++) begin
      if (picked[c]) begin
        picked_state |= status[c].state;
        picked_losses |= status[c].losses;
        picked_errors |= status[c].errors;
        picked_words |= status[c].words[RegBits-1:0];
        picked_hold |= hold_q[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // READ VALUE
  // ---------------------------------------------------------------------------

  logic [2*RegBits-1:0] link_test_wide;
  logic [  RegBits-1:0] test_value;
  logic [  RegBits-1:0] status_value;

  assign link_test_wide = (2 * RegBits)'(link_test_q);

  // OUT_TEST_INJECT reads as zero
  always_comb begin
    unique case (read_index_i[2:0])
      LinkTest0Word: test_value = link_test_wide[RegBits-1:0];
      LinkTest1Word: test_value = link_test_wide[2*RegBits-1:RegBits];
      ExchTestWord: test_value = RegBits'(exch_test_q);
      OutTestWord: test_value = RegBits'(out_test_q);
      default: test_value = '0;
    endcase
  end

  always_comb begin
    unique case (read_word_i)
      StateWord: begin
        status_value = '0;
        status_value[StateBits-1:0] = picked_state;
        status_value[LossesLsb+:PrbsLossBits] = picked_losses;
      end
      ErrorsWord:  status_value = picked_errors;
      WordsLoWord: status_value = picked_words;
      WordsHiWord: status_value = RegBits'(picked_hold);
    endcase
  end

  assign read_value_o = read_sel_i == SelLinkTest ? test_value : status_value;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  one_checker_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(picked));

  status_read_picks_a_checker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_i && (read_sel_i == SelPrbsStatus || read_sel_i == SelExchPrbsStatus) |-> $onehot(
      picked
  ));

  one_clear_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {exch_prbs_clear_o, prbs_clear_o}
  ));

  inject_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_inject_o != '0 |=> out_inject_o == '0);

  hold_moves_on_words_lo_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(read_i && read_word_i == WordsLoWord) |=> $stable(
      hold_q
  ));

  // verilator lint_on SYNCASYNCNET

endmodule
