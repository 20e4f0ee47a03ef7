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
    SelWindow
  } sel_e;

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
    logic [5:0]  index;   // link, core row, exchange lane or readout register
    win_e        win;
    logic        active;  // active-bank window, read only
    logic [15:0] word;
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
