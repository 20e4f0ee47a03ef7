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

  function automatic decode_t decode(logic [AddrBits-1:0] addr);
    decode_t result;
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
        end
      endcase
    end else if (addr[AddrBits-1:8] == RegLinkStatus[AddrBits-1:8]) begin
      if (32'(addr[7:2]) < Cfg.NumLinks) result.sel = SelLinkStatus;
    end else if (addr[AddrBits-1:8] == RegExchStatus[AddrBits-1:8]) begin
      result.index = 6'(addr[4:3]);
      if (32'(addr[7:3]) < NumExchLanes) result.sel = addr[2] ? SelExchCount : SelExchStatus;
    end else if (addr[AddrBits-1:12] == WinCalShadow[AddrBits-1:12] ||
                 addr[AddrBits-1:12] == WinCalActive[AddrBits-1:12]) begin
      result.win = TargetCal;
      result.active = addr[AddrBits-1:12] == WinCalActive[AddrBits-1:12];
      result.word = {6'b0, addr[11:2]};
      if (32'(addr[11:2]) < CalWords) result.sel = SelWindow;
    end else if (addr[AddrBits-1:13] == WinIsoShadow[AddrBits-1:13] ||
                 addr[AddrBits-1:13] == WinIsoActive[AddrBits-1:13]) begin
      result.win = TargetIso;
      result.active = addr[AddrBits-1:13] == WinIsoActive[AddrBits-1:13];
      result.word = {5'b0, addr[12:2]};
      if (32'(addr[12:2]) < IsoWords) result.sel = SelWindow;
    end else if (addr[AddrBits-1:12] == WinPileupShadow[AddrBits-1:12] ||
                 addr[AddrBits-1:12] == WinPileupActive[AddrBits-1:12]) begin
      result.win = TargetPileup;
      result.active = addr[AddrBits-1:12] == WinPileupActive[AddrBits-1:12];
      result.word = {6'b0, addr[11:2]};
      if (Cfg.HasPileup && 32'(addr[11:2]) < PileupWords && 32'(addr[6:2]) < PileupIetaBins) begin
        result.sel = SelWindow;
      end
    end else if (addr[AddrBits-1:13] == WinEgShapeShadow[AddrBits-1:13] ||
                 addr[AddrBits-1:13] == WinEgShapeActive[AddrBits-1:13]) begin
      result.win = TargetEgShape;
      result.active = addr[AddrBits-1:13] == WinEgShapeActive[AddrBits-1:13];
      result.word = {5'b0, addr[12:2]};
      if (32'(addr[12:2]) < EgShapeWords) result.sel = SelWindow;
    end else if (addr[AddrBits-1:12] == WinEgHoeShadow[AddrBits-1:12] ||
                 addr[AddrBits-1:12] == WinEgHoeActive[AddrBits-1:12]) begin
      result.win = TargetEgHoe;
      result.active = addr[AddrBits-1:12] == WinEgHoeActive[AddrBits-1:12];
      result.word = {6'b0, addr[11:2]};
      if (32'(addr[11:2]) < EgHoeWords) result.sel = SelWindow;
    end else if (addr[AddrBits-1:12] == WinJetShadow[AddrBits-1:12] ||
                 addr[AddrBits-1:12] == WinJetActive[AddrBits-1:12]) begin
      result.win = TargetJet;
      result.active = addr[AddrBits-1:12] == WinJetActive[AddrBits-1:12];
      result.word = {6'b0, addr[11:2]};
      if (32'(addr[11:2]) < JetWords) result.sel = SelWindow;
    end else if (addr[AddrBits-1] == WinSpy[AddrBits-1]) begin
      result.win  = TargetSpy;
      result.word = {1'b0, addr[16:2]};
      if (Cfg.HasSpy && (32'(addr[10:2]) < SpyLinkWords || 32'(addr[10:2]) == SpyValidWord ||
                         32'(addr[10:2]) == SpyValidWord + 1)) begin
        result.sel = SelWindow;
      end
    end

    // Every register and window word sits on a word address
    if (addr[1:0] != '0) result.sel = SelNone;
    return result;
  endfunction

  assign decode_o = decode(addr_i);

endmodule
