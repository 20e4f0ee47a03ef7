// Address decode of the register block, shared by the read and write channels.
module dtau_csr_decode
  import dtau_pkg::*;
  import dtau_csr_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input  logic    [AddrBits-1:0] addr_i,
    output decode_t                decode_o
);

  localparam int unsigned CalWords = 1 << cal_addr_bits(Cfg);
  localparam int unsigned IsoWords = 1 << iso_addr_bits(Cfg);
  localparam int unsigned EgShapeWords = 1 << eg_shape_addr_bits(Cfg);
  localparam int unsigned EgHoeWords = 1 << eg_hoe_addr_bits(Cfg);
  localparam int unsigned JetWords = 1 << jet_addr_bits(Cfg);
  localparam int unsigned PileupIetaBins = Cfg.GridCols / 2;
  localparam int unsigned PileupWords = PileupBins * 32;
  localparam int unsigned SpyLinkWords = 8 * Cfg.NumLinks;
  localparam int unsigned SpyValidWord = 288;  // link validity, two words
  localparam logic [15:0] SpyCtrlWord = 16'h8000;  // SPY_CTRL, past the spy RAM words
  localparam int unsigned PrbsWinBits = 10;  // 64 checkers of four words

  // ---------------------------------------------------------------------------
  // LUT WINDOWS
  // ---------------------------------------------------------------------------

  // A LUT window is mapped up to its word count, and the pile-up window only
  // in the first row_words words of every 32 (its |ieta| bins).
  typedef struct packed {
    logic [AddrBits-1:0] shadow;
    logic [AddrBits-1:0] active;
    logic [4:0]          span;       // address bits of one bank
    logic [31:0]         words;      // zero when the LUT is not built
    logic [5:0]          row_words;
    win_e                target;
  } lut_window_t;

  localparam int unsigned NumLutWindows = 6;

  localparam logic [31:0] PileupMapped = Cfg.HasPileup ? 32'(PileupWords) : 32'd0;
  localparam logic [5:0] PileupRowWords = 6'(PileupIetaBins);

  localparam lut_window_t [NumLutWindows-1:0] LutWindows = '{
      '{WinJetShadow, WinJetActive, 5'd12, 32'(JetWords), 6'd32, TargetJet},
      '{WinEgHoeShadow, WinEgHoeActive, 5'd12, 32'(EgHoeWords), 6'd32, TargetEgHoe},
      '{WinEgShapeShadow, WinEgShapeActive, 5'd13, 32'(EgShapeWords), 6'd32, TargetEgShape},
      '{WinPileupShadow, WinPileupActive, 5'd12, PileupMapped, PileupRowWords, TargetPileup},
      '{WinIsoShadow, WinIsoActive, 5'd13, 32'(IsoWords), 6'd32, TargetIso},
      '{WinCalShadow, WinCalActive, 5'd12, 32'(CalWords), 6'd32, TargetCal}
  };

  function automatic logic in_bank(logic [AddrBits-1:0] addr, logic [AddrBits-1:0] base,
                                   logic [4:0] span);
    return (addr >> span) == (base >> span);
  endfunction

  function automatic logic [15:0] bank_word(logic [AddrBits-1:0] addr, logic [4:0] span);
    logic [AddrBits-1:0] offset;
    offset = addr & ((AddrBits'(1) << span) - AddrBits'(1));
    return 16'(offset >> 2);
  endfunction

  // ---------------------------------------------------------------------------
  // ADDRESS MAP
  // ---------------------------------------------------------------------------

  function automatic decode_t decode(logic [AddrBits-1:0] addr);
    decode_t result;
    logic    in_shadow;
    logic    in_active;
    result = '{sel: SelNone, index: addr[7:2], win: TargetCal, active: 1'b0, word: '0};
    if (addr[AddrBits-1:8] == '0) begin
      unique case (addr[7:0])
        RegId[7:0]: result.sel = SelId;
        RegCaps[7:0]: result.sel = SelCaps;
        RegCtrl[7:0]: result.sel = SelCtrl;
        RegStatus[7:0]: result.sel = SelStatus;
        RegOrbitLen[7:0]: result.sel = SelOrbitLen;
        RegReleaseLat[7:0]: result.sel = SelReleaseLat;
        RegSeedThr[7:0]: result.sel = SelSeedThr;
        RegNttThr[7:0]: result.sel = SelNttThr;
        RegLinkMask0[7:0]: result.sel = SelLinkMask0;
        RegLinkMask1[7:0]: result.sel = SelLinkMask1;
        RegOrbitCount[7:0]: result.sel = SelOrbitCount;
        RegErrSticky[7:0]: result.sel = SelErrSticky;
        RegIrqEnable[7:0]: result.sel = SelIrqEnable;
        RegLutStatus[7:0]: result.sel = SelLutStatus;
        RegLutCommit[7:0]: result.sel = SelLutCommit;
        RegLutErrCount[7:0]: result.sel = SelLutErrCount;
        RegLutErrCapture[7:0]: result.sel = SelLutErrCapture;
        RegDropCount[7:0]: result.sel = SelDropCount;
        RegEgThr[7:0]: result.sel = SelEgThr;
        RegEgDropCount[7:0]: result.sel = SelEgDropCount;
        RegJetThr[7:0]: result.sel = SelJetThr;
        RegJetDropCount[7:0]: result.sel = SelJetDropCount;
        RegSumThr[7:0]: result.sel = SelSumThr;
        RegHtThr[7:0]: result.sel = SelHtThr;
        RegRegionId[7:0]: result.sel = SelRegionId;
        RegExchId[7:0]: result.sel = SelExchId;
        RegExchMask[7:0]: result.sel = SelExchMask;
        RegDitauThr[7:0]: result.sel = SelDitauThr;
        RegDitauWp[7:0]: result.sel = SelDitauWp;
        RegDitauDr2[7:0]: result.sel = SelDitauDr2;
        RegSpyCtrl[7:0]: begin
          if (Cfg.HasSpy) begin
            result.sel  = SelWindow;
            result.win  = TargetSpy;
            result.word = SpyCtrlWord;
          end
        end
        default: begin
          if (addr[7:5] == RegSumCoef[7:5] && 32'(addr[4:2]) < core_rows(Cfg)) begin
            result.sel = SelSumCoef;
          end
          if (addr[7:5] == RegReadoutCtrl[7:5] && addr[7:0] <= RegReadoutEccCount[7:0]) begin
            result.sel = SelReadout;
          end
          if (addr[7:0] >= RegLinkTest0[7:0] && addr[7:0] <= RegOutTestInject[7:0]) begin
            result.sel = SelLinkTest;
          end
        end
      endcase
    end else if (addr[AddrBits-1:8] == RegLinkStatus[AddrBits-1:8]) begin
      if (32'(addr[7:2]) < Cfg.NumLinks) result.sel = SelLinkStatus;
    end else if (addr[AddrBits-1:8] == RegExchStatus[AddrBits-1:8]) begin
      result.index = 6'(addr[4:3]);
      if (32'(addr[7:3]) < NumExchLanes) result.sel = addr[2] ? SelExchCount : SelExchStatus;
    end else if (addr[AddrBits-1:PrbsWinBits] == WinPrbsStatus[AddrBits-1:PrbsWinBits]) begin
      result.index = addr[PrbsWinBits-1:4];
      result.word  = 16'(addr[3:2]);
      if (32'(result.index) < Cfg.NumLinks) result.sel = SelPrbsStatus;
    end else if (addr[AddrBits-1:PrbsWinBits] == WinExchPrbsStatus[AddrBits-1:PrbsWinBits]) begin
      result.index = addr[PrbsWinBits-1:4];
      result.word  = 16'(addr[3:2]);
      if (32'(result.index) < NumExchLanes) result.sel = SelExchPrbsStatus;
    end else if (addr[AddrBits-1] == WinSpy[AddrBits-1]) begin
      result.win  = TargetSpy;
      result.word = {1'b0, addr[16:2]};
      if (Cfg.HasSpy && (32'(addr[10:2]) < SpyLinkWords || 32'(addr[10:2]) == SpyValidWord ||
                         32'(addr[10:2]) == SpyValidWord + 1)) begin
        result.sel = SelWindow;
      end
    end else begin
      for (int unsigned i = 0; i < NumLutWindows; i++) begin
        in_shadow = in_bank(addr, LutWindows[i].shadow, LutWindows[i].span);
        in_active = in_bank(addr, LutWindows[i].active, LutWindows[i].span);
        if (in_shadow || in_active) begin
          result.win = LutWindows[i].target;
          result.active = in_active;
          result.word = bank_word(addr, LutWindows[i].span);
          if (32'(result.word) < LutWindows[i].words &&
              32'(result.word[4:0]) < LutWindows[i].row_words) begin
            result.sel = SelWindow;
          end
        end
      end
    end

    // Every register and window word sits on a word address
    if (addr[1:0] != '0) result.sel = SelNone;
    return result;
  endfunction

  assign decode_o = decode(addr_i);

endmodule
