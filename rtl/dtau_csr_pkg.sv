// Address decode types shared by the register block and its parts.
package dtau_csr_pkg;

  // Register selected by an address
  typedef enum logic [5:0] {
    SelNone,
    SelId,
    SelCaps,
    SelCtrl,
    SelStatus,
    SelOrbitLen,
    SelReleaseLat,
    SelSeedThr,
    SelNttThr,
    SelLinkMask0,
    SelLinkMask1,
    SelOrbitCount,
    SelErrSticky,
    SelIrqEnable,
    SelLutStatus,
    SelLutCommit,
    SelLutErrCount,
    SelLutErrCapture,
    SelDropCount,
    SelEgThr,
    SelEgDropCount,
    SelJetThr,
    SelJetDropCount,
    SelSumThr,
    SelHtThr,
    SelRegionId,
    SelExchId,
    SelExchMask,
    SelDitauThr,
    SelDitauWp,
    SelDitauDr2,
    SelSumCoef,
    SelLinkStatus,
    SelExchStatus,
    SelExchCount,
    SelReadout,
    SelLinkTest,
    SelPrbsStatus,
    SelExchPrbsStatus,
    SelWindow
  } sel_e;

  // Link test registers and PRBS status windows
  localparam logic [dtau_pkg::AddrBits-1:0] RegLinkTest0 = 18'h000C0;
  localparam logic [dtau_pkg::AddrBits-1:0] RegLinkTest1 = 18'h000C4;
  localparam logic [dtau_pkg::AddrBits-1:0] RegExchTest = 18'h000C8;
  localparam logic [dtau_pkg::AddrBits-1:0] RegOutTest = 18'h000CC;
  localparam logic [dtau_pkg::AddrBits-1:0] RegOutTestInject = 18'h000D0;
  localparam logic [dtau_pkg::AddrBits-1:0] WinPrbsStatus = 18'h00400;  // + 16 * lane + 4 * word
  localparam logic [dtau_pkg::AddrBits-1:0] WinExchPrbsStatus = 18'h00800;  // + 16 * lane + 4 * word

  // Window ports
  typedef enum logic [2:0] {
    TargetCal,
    TargetIso,
    TargetPileup,
    TargetSpy,
    TargetEgShape,
    TargetEgHoe,
    TargetJet
  } win_e;

  localparam int unsigned NumTargets = 7;

  typedef struct packed {
    sel_e        sel;
    logic [5:0]  index;   // link, core row, exchange lane, readout or link test register
    win_e        win;
    logic        active;  // active-bank window, read only
    logic [15:0] word;    // window word, or status word of a PRBS checker
  } decode_t;

  // Saturating event count of up to 32 bits. An event in the cycle of a
  // clear wins and leaves the count at 1.
  function automatic logic [31:0] next_count(logic [31:0] count, int unsigned width,
                                             logic event_seen, logic clear);
    logic [31:0] full;
    full = 32'hFFFF_FFFF >> (32 - width);
    if (event_seen) return clear ? 32'd1 : ((count == full) ? count : count + 32'd1);
    if (clear) return '0;
    return count;
  endfunction

endpackage
