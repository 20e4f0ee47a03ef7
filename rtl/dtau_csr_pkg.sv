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

endpackage
