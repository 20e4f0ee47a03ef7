// Shared configuration, types and constants of the tau trigger processor.
package dtau_pkg;

  // ---------------------------------------------------------------------------
  // CONFIGURATION STRUCT
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned NumLinks;     // input links
    int unsigned GridRows;     // phi rows, halo included
    int unsigned GridCols;     // eta columns, halo included
    int unsigned HaloRows;
    int unsigned HaloCols;
    int unsigned EtBits;       // tower ET width
    int unsigned IsoHalfRows;  // isolation window is 2*IsoHalfRows+1 rows
    int unsigned IsoHalfCols;  // and 2*IsoHalfCols+1 columns
    int unsigned MergeRows;    // phi reach of the merge window
    int unsigned RowKeep;      // seeds kept per row by the pre-sort
    int unsigned NumOut;       // candidates sent, split over two links
    int unsigned IetaBinBits;  // |ieta| bin width in LUT addresses
    int unsigned NttShift;     // compressed nTT = min(nTT >> NttShift, 7)
    int unsigned JetHalf;      // jet window is 2*JetHalf+1 square
    int unsigned ReadoutXings;     // crossings held by the latency buffer
    int unsigned DerandFragments;  // fragments held by the derandomizer payload
    int unsigned DerandDescs;      // descriptor FIFO entries
    int unsigned BusyReaction;     // L1As the timing system may send after busy rises
    bit          HasSpy;
    bit          HasPileup;
  } dtau_cfg_t;

  localparam dtau_cfg_t CfgFull = '{
      NumLinks: 36,
      GridRows: 16,
      GridCols: 36,
      HaloRows: 4,
      HaloCols: 4,
      EtBits: 9,
      IsoHalfRows: 4,
      IsoHalfCols: 2,
      MergeRows: 2,
      RowKeep: 4,
      NumOut: 12,
      IetaBinBits: 4,
      NttShift: 5,
      JetHalf: 4,
      ReadoutXings: 512,
      DerandFragments: 16,
      DerandDescs: 32,
      BusyReaction: 8,
      HasSpy: 1'b1,
      HasPileup: 1'b1
  };

  localparam dtau_cfg_t CfgMin = '{
      NumLinks: 36,
      GridRows: 16,
      GridCols: 36,
      HaloRows: 4,
      HaloCols: 4,
      EtBits: 9,
      IsoHalfRows: 4,
      IsoHalfCols: 2,
      MergeRows: 2,
      RowKeep: 4,
      NumOut: 12,
      IetaBinBits: 4,
      NttShift: 5,
      JetHalf: 4,
      ReadoutXings: 512,
      DerandFragments: 16,
      DerandDescs: 32,
      BusyReaction: 8,
      HasSpy: 1'b0,
      HasPileup: 1'b0
  };

  localparam dtau_cfg_t CfgReduced = '{
      NumLinks: 4,
      GridRows: 6,
      GridCols: 8,
      HaloRows: 1,
      HaloCols: 1,
      EtBits: 4,
      IsoHalfRows: 1,
      IsoHalfCols: 1,
      MergeRows: 2,
      RowKeep: 2,
      NumOut: 4,
      IetaBinBits: 2,
      NttShift: 2,
      JetHalf: 1,
      ReadoutXings: 16,
      DerandFragments: 4,
      DerandDescs: 8,
      BusyReaction: 2,
      HasSpy: 1'b1,
      HasPileup: 1'b1
  };

  // Formal only: the reduced build with a latency buffer of two crossings,
  // so that the readout_window proof reaches the oldest edge of the recorded
  // window within its depth. No build uses it.
  localparam dtau_cfg_t CfgReducedShortBuffer = '{
      NumLinks: 4,
      GridRows: 6,
      GridCols: 8,
      HaloRows: 1,
      HaloCols: 1,
      EtBits: 4,
      IsoHalfRows: 1,
      IsoHalfCols: 1,
      MergeRows: 2,
      RowKeep: 2,
      NumOut: 4,
      IetaBinBits: 2,
      NttShift: 2,
      JetHalf: 1,
      ReadoutXings: 2,
      DerandFragments: 4,
      DerandDescs: 8,
      BusyReaction: 2,
      HasSpy: 1'b1,
      HasPileup: 1'b1
  };

  // Build selection for tools that cannot pass a struct parameter
`ifdef DTAU_BUILD_MIN
  localparam dtau_cfg_t CfgBuild = CfgMin;
`elsif DTAU_BUILD_REDUCED
  localparam dtau_cfg_t CfgBuild = CfgReduced;
`else
  localparam dtau_cfg_t CfgBuild = CfgFull;
`endif

  // ---------------------------------------------------------------------------
  // FIXED CONSTANTS
  // ---------------------------------------------------------------------------

  localparam int unsigned MaxLinks = 36;  // register and frame field width
  localparam int unsigned LinkIdBits = 6;
  localparam int unsigned WordBits = 32;
  localparam int unsigned CyclesPerBx = 10;
  localparam int unsigned FrameWords = 10;
  localparam int unsigned PayloadWords = 8;
  localparam int unsigned TowerSlots = 16;  // tower slots in one input frame
  localparam int unsigned TowerBits = 16;
  localparam int unsigned BxBits = 12;
  localparam int unsigned OrbitBits = 32;
  localparam int unsigned OrbitLenBits = 12;
  localparam int unsigned ReleaseLatBits = 10;
  localparam int unsigned OrbitLenMin = 16;
  localparam int unsigned OrbitLenReset = 3564;
  localparam int unsigned ReleaseLatReset = 64;
  localparam int unsigned ThrBits = 9;

  // Elastic buffer and deskew window, ages in cycles from the BC0 header on
  // the pins to the release of BX 0
  localparam int unsigned ElasticDepth = 32;
  localparam int unsigned ElasticAddrBits = 5;
  localparam int unsigned AnchorAgeMin = 3;
  localparam int unsigned AnchorAgeMax = 34;

  // Lanes that share one copy of the release timeline
  localparam int unsigned LaneGroupLinks = 6;

  // Link state machine
  localparam int unsigned AlignGoodFrames = 9;  // BC0 frame plus eight
  localparam int unsigned DownBadFrames = 4;
  localparam int unsigned LinkCountBits = 8;

  // Schedule, in cycles after the release of a crossing's header (phase 0)
  localparam int unsigned GridPresent = 16;  // grid output shows the crossing
  localparam int unsigned RowOut = 28;  // row pipeline gives core row 0
  localparam int unsigned OutputOffset = 46;  // word 0 on link_tx_o
  localparam int unsigned OutputLatency = 40;  // last input word to word 0
  localparam int unsigned CommitHold = 64;  // swap to commit-done
  localparam int unsigned JetRowOut = 32;  // jet finder gives core row 0
  localparam int unsigned JetWordOut = 46;  // calibrated jet pair 0 to the framer
  localparam int unsigned TowerSumsOut = 45;  // tower sums shown for ten cycles
  localparam int unsigned JetSumsOut = 55;  // jet sums shown for ten cycles
  localparam int unsigned SumsFrameStart = 50;  // sums word 0 formed
  localparam int unsigned SumsOffset = 51;  // word 0 on the sums link
  localparam int unsigned SumsLatency = 45;
  localparam int unsigned LastConfigRead = 57;  // pair rule of the last neighbour rank
  localparam int unsigned ExchWindowFirst = 46;  // word 0 on exch_rx_i, earliest
  localparam int unsigned ExchWindowLast = 48;  // word 0 on exch_rx_i, latest
  localparam int unsigned DitauFrameStart = 53;  // di-tau word 0 formed
  localparam int unsigned DitauOffset = 54;  // word 0 on the di-tau link
  localparam int unsigned DitauLatency = 48;

  // Algorithm widths
  localparam int unsigned RawEtBits = 12;
  localparam int unsigned CalEtBits = 12;
  localparam int unsigned IsoBits = 13;
  localparam int unsigned IsoMax = (1 << IsoBits) - 1;
  localparam int unsigned CompEtBits = 4;
  localparam int unsigned CompNttBits = 3;
  localparam int unsigned ShapeBits = 2;
  localparam int unsigned EgShapeBits = 8;  // included neighbours of an e/gamma cluster
  localparam int unsigned HoeBits = 3;  // tower H/E code
  localparam int unsigned LutCodeBits = 3;  // LUT number in the error capture
  localparam int unsigned CalFactorBits = 10;
  localparam int unsigned CalFracBits = 8;
  localparam int unsigned CalDefault = 256;  // factor 1.0
  localparam int unsigned IsoThrBits = 9;
  localparam int unsigned PileupBits = 8;
  localparam int unsigned EtaIdxBits = 5;
  localparam int unsigned PhiIdxBits = 3;
  localparam int unsigned SeedCountBits = 7;
  localparam int unsigned NttBits = 8;

  // Jets
  localparam int unsigned JetEtBits = 16;  // raw jet ET, exact
  localparam int unsigned JetCalEtBits = 13;
  localparam int unsigned JetCalEtMax = (1 << JetCalEtBits) - 1;
  localparam int unsigned JetCompBits = 5;
  localparam int unsigned JetCountBits = 7;
  localparam int unsigned JetFactorsPerWord = 2;
  localparam int unsigned JetWordBits = JetFactorsPerWord * CalFactorBits;
  localparam logic [JetWordBits-1:0] JetLutDefault = {
    JetFactorsPerWord{CalFactorBits'(CalDefault)}
  };

  // Energy sums
  localparam int unsigned MaxCoreRows = 8;  // coefficient registers
  localparam int unsigned RowSumBits = 14;  // 28 x 511, exact
  localparam int unsigned SumEtBits = 17;  // ET and HT, exact
  localparam int unsigned CoefBits = 16;  // signed, 14 fraction bits
  localparam int unsigned CoefFracBits = 14;
  localparam int unsigned SumVecBits = 19;  // Ex, Ey, MHTx, MHTy after rounding
  localparam int unsigned HtThrBits = JetCalEtBits;
  localparam int unsigned HtCountBits = 7;

  typedef struct packed {
    logic signed [CoefBits-1:0] sin;  // register bits [31:16]
    logic signed [CoefBits-1:0] cos;  // register bits [15:0]
  } dtau_coef_t;

  typedef struct packed {
    logic [SumEtBits-1:0]         et;
    logic signed [SumVecBits-1:0] ex;
    logic signed [SumVecBits-1:0] ey;
  } dtau_tower_sums_t;

  typedef struct packed {
    logic [SumEtBits-1:0]         ht;
    logic signed [SumVecBits-1:0] mhtx;
    logic signed [SumVecBits-1:0] mhty;
    logic [HtCountBits-1:0]       ht_count;
  } dtau_jet_sums_t;

  // Compressed jet ET: the number of thresholds at or below the value
  localparam int unsigned JetCompSteps = 31;
  localparam logic [JetCompSteps-1:0][JetEtBits-1:0] JetCompTable = {
    16'd4000,
    16'd3200,
    16'd2400,
    16'd2000,
    16'd1600,
    16'd1280,
    16'd1120,
    16'd960,
    16'd800,
    16'd640,
    16'd560,
    16'd480,
    16'd400,
    16'd360,
    16'd320,
    16'd280,
    16'd240,
    16'd200,
    16'd180,
    16'd160,
    16'd140,
    16'd120,
    16'd100,
    16'd80,
    16'd70,
    16'd60,
    16'd50,
    16'd40,
    16'd30,
    16'd20,
    16'd10
  };

  // Compressed ET: the number of thresholds at or below the value
  localparam int unsigned CompEtSteps = 15;
  localparam logic [CompEtSteps-1:0][RawEtBits-1:0] CompEtTable = {
    12'd520,
    12'd360,
    12'd260,
    12'd180,
    12'd130,
    12'd100,
    12'd80,
    12'd64,
    12'd52,
    12'd44,
    12'd36,
    12'd30,
    12'd24,
    12'd16,
    12'd8
  };

  // LUT sizes of the full build
  localparam int unsigned CalLutWords = 1024;
  localparam int unsigned IsoLutWords = 2048;
  localparam int unsigned PileupBins = 8;
  localparam int unsigned PileupIetaMax = 18;

  // ---------------------------------------------------------------------------
  // DERIVED SIZES
  // ---------------------------------------------------------------------------

  function automatic int unsigned core_rows(dtau_cfg_t cfg);
    return cfg.GridRows - 2 * cfg.HaloRows;
  endfunction

  function automatic int unsigned core_cols(dtau_cfg_t cfg);
    return cfg.GridCols - 2 * cfg.HaloCols;
  endfunction

  // |ieta| bin of a grid column, abs(ieta) - 1
  function automatic int unsigned ieta_bin(dtau_cfg_t cfg, int unsigned col);
    return (col < cfg.GridCols / 2) ? cfg.GridCols / 2 - 1 - col : col - cfg.GridCols / 2;
  endfunction

  function automatic int unsigned towers_per_link(dtau_cfg_t cfg);
    return (cfg.GridRows * cfg.GridCols) / cfg.NumLinks;
  endfunction

  function automatic int unsigned num_cand(dtau_cfg_t cfg);
    return core_rows(cfg) * cfg.RowKeep;
  endfunction

  function automatic int unsigned cal_addr_bits(dtau_cfg_t cfg);
    return cfg.IetaBinBits + CompEtBits + ShapeBits;
  endfunction

  function automatic int unsigned iso_addr_bits(dtau_cfg_t cfg);
    return cfg.IetaBinBits + CompEtBits + CompNttBits;
  endfunction

  // Jet seeds of one row are at least JetHalf + 1 columns apart, so each
  // group of that many core columns holds at most one.
  function automatic int unsigned jet_group_cols(dtau_cfg_t cfg);
    return cfg.JetHalf + 1;
  endfunction

  function automatic int unsigned jet_slots(dtau_cfg_t cfg);
    return (core_cols(cfg) + cfg.JetHalf) / (cfg.JetHalf + 1);
  endfunction

  function automatic int unsigned jet_max(dtau_cfg_t cfg);
    return ((core_rows(cfg) + cfg.JetHalf) / (cfg.JetHalf + 1)) * jet_slots(cfg);
  endfunction

  function automatic int unsigned jet_addr_bits(dtau_cfg_t cfg);
    return cfg.IetaBinBits + JetCompBits - 1;
  endfunction

  function automatic int unsigned lane_groups(dtau_cfg_t cfg);
    return (cfg.NumLinks + LaneGroupLinks - 1) / LaneGroupLinks;
  endfunction

  // Shape LUT words hold 32 decisions picked by the low five shape bits
  localparam int unsigned EgShapeSelBits = 5;
  localparam int unsigned EgShapeWordBits = 1 << EgShapeSelBits;

  function automatic int unsigned eg_shape_addr_bits(dtau_cfg_t cfg);
    return cfg.IetaBinBits + CompEtBits + EgShapeBits - EgShapeSelBits;
  endfunction

  // H/E LUT words hold 16 decisions picked by {H/E code, fine grain}
  localparam int unsigned EgHoeSelBits = HoeBits + 1;
  localparam int unsigned EgHoeWordBits = 1 << EgHoeSelBits;

  function automatic int unsigned eg_hoe_addr_bits(dtau_cfg_t cfg);
    return cfg.IetaBinBits + CompEtBits;
  endfunction

  // ---------------------------------------------------------------------------
  // LINK AND FRAME TYPES
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [WordBits-1:0] data;
    logic                valid;
    logic                sof;
  } dtau_link_t;

  typedef enum logic [1:0] {
    LinkDown     = 2'd0,
    LinkAligning = 2'd1,
    LinkUp       = 2'd2
  } dtau_link_state_e;

  // Receiver class written beside the trailer word
  typedef enum logic [1:0] {
    RxGood    = 2'd0,
    RxFraming = 2'd1,
    RxCrc     = 2'd2,
    RxId      = 2'd3
  } dtau_rx_class_e;

  // Released frame class, in priority order
  typedef enum logic [2:0] {
    FrameGood    = 3'd0,
    FrameFraming = 3'd1,
    FrameCrc     = 3'd2,
    FrameId      = 3'd3,
    FrameBx      = 3'd4
  } dtau_frame_class_e;

  // Header field positions, input and output frames
  localparam int unsigned HdrBxLsb = 0;
  localparam int unsigned HdrBc0Bit = 12;
  localparam int unsigned HdrIdLsb = 13;
  localparam int unsigned OutHdrLinkBit = 13;
  localparam int unsigned OutHdrMaskLsb = 14;
  localparam int unsigned OutHdrOverflowBit = 18;
  localparam int unsigned OutHdrBankBit = 19;
  localparam int unsigned OutHdrInitBit = 20;
  localparam int unsigned OutHdrInvalidBit = 21;

  // ---------------------------------------------------------------------------
  // CROSSING TAG AND RELEASE TIMELINE
  // ---------------------------------------------------------------------------

  localparam int unsigned NumExchLanes = 4;  // below links 0 and 1, above links 0 and 1
  localparam int unsigned RegionIdBits = 6;

  typedef struct packed {
    logic [BxBits-1:0]       bx;
    logic                    bc0;
    logic [OrbitBits-1:0]    orbit;
    logic                    bank;
    logic                    lut_ready;  // LUT init done in cycle R - 1
    logic                    playback;   // payload played back from the spy RAM
    logic [RegionIdBits-1:0] region_id;
    logic [NumExchLanes-1:0] exch_mask;
  } dtau_tag_t;

  typedef struct packed {
    logic       active;  // release timeline running
    logic       start;   // phase 0: headers leave the elastic buffers
    logic [3:0] phase;   // 0 to 9
    dtau_tag_t  tag;     // crossing being released
  } dtau_rel_t;

  // ---------------------------------------------------------------------------
  // CANDIDATES
  // ---------------------------------------------------------------------------

  // Row pipeline to calibration, one per pre-sort slot
  typedef struct packed {
    logic                  valid;
    logic [RawEtBits-1:0]  raw_et;
    logic [8:0]            seed_et;
    logic [EtaIdxBits-1:0] eta;
    logic [PhiIdxBits-1:0] phi;
    logic [3:0]            ieta_bin;
    logic [ShapeBits-1:0]  shape;
    logic [IsoBits-1:0]    iso;
    logic                  q_core;
    logic                  q_window;
    logic [RawEtBits-1:0]  eg_et;         // e/gamma cluster ET, saturated
    logic [EgShapeBits-1:0] eg_shape;     // included neighbours
    logic [HoeBits-1:0]    hoe;           // seed tower H/E code
    logic                  fg;            // seed tower fine grain
    logic                  eg_q_cluster;  // invalid tower in the 3 x 3 cluster
  } dtau_cluster_t;

  // Jet finder to the jet path, one per slot of a core row
  typedef struct packed {
    logic                   valid;
    logic [JetEtBits-1:0]   et;        // raw jet ET after pile-up subtraction
    logic [JetCompBits-1:0] comp;      // compressed raw ET, the jet LUT address
    logic [EtaIdxBits-1:0]  eta;
    logic [PhiIdxBits-1:0]  phi;
    logic [3:0]             ieta_bin;
    logic                   q_window;  // invalid tower in the window
  } dtau_jet_t;

  // Per-crossing summary that travels beside the candidates
  typedef struct packed {
    dtau_tag_t                tag;
    logic [NttBits-1:0]       ntt;
    logic [CompNttBits-1:0]   ntt_comp;
    logic [SeedCountBits-1:0] seeds;
    logic [SeedCountBits-1:0] presort_overflow;
    logic [SeedCountBits-1:0] unmerged;
    logic [MaxLinks-1:0]      link_valid;
    logic                     pu_sec;      // pile-up lookup corrected an entry
    logic                     pu_ded;      // pile-up lookup met an uncorrectable entry
  } dtau_xing_t;

  // Output candidate word fields
  localparam int unsigned CandValidBit = 31;
  localparam int unsigned CandEtLsb = 19;
  localparam int unsigned CandEtaLsb = 14;
  localparam int unsigned CandPhiLsb = 11;
  localparam int unsigned CandTightBit = 10;
  localparam int unsigned CandLooseBit = 9;
  localparam int unsigned CandQLutBit = 8;
  localparam int unsigned CandQMergedBit = 7;
  localparam int unsigned CandQWindowBit = 6;
  localparam int unsigned CandQCoreBit = 5;

  // E/gamma candidate word fields; valid, ET, eta and phi as above
  localparam int unsigned EgShapePassBit = 10;
  localparam int unsigned EgHoePassBit = 9;
  localparam int unsigned EgQLutBit = 8;
  localparam int unsigned EgQMergedBit = 7;
  localparam int unsigned EgQClusterBit = 6;
  localparam int unsigned EgFineGrainBit = 5;

  // Frame kind, region ID and playback bit in the output header
  localparam int unsigned OutHdrKindLsb = 22;
  localparam int unsigned OutKindBits = 3;
  localparam int unsigned OutHdrRegionLsb = 25;
  localparam int unsigned OutHdrPlaybackBit = 31;
  typedef enum logic [OutKindBits-1:0] {
    KindTau   = 3'd0,
    KindEg    = 3'd1,
    KindJet   = 3'd2,
    KindSums  = 3'd3,
    KindDitau = 3'd4
  } dtau_out_kind_e;

  // Jet word fields; valid as above
  localparam int unsigned JetWordEtLsb = 18;
  localparam int unsigned JetWordEtaLsb = 13;
  localparam int unsigned JetWordPhiLsb = 10;
  localparam int unsigned JetQLutBit = 9;
  localparam int unsigned JetQWindowBit = 8;

  // Output links
  localparam int unsigned NumTxLinks = 8;  // tau 0-1, e/gamma 2-3, jets 4-5, sums 6, di-tau 7
  localparam int unsigned SumsLink = 6;
  localparam int unsigned DitauLink = 7;

  // Sums frame words 2 to 7 and summary fields; the low summary bits are
  // those of jet link 1
  localparam int unsigned SumsWordEt = 2;
  localparam int unsigned SumsWordEx = 3;
  localparam int unsigned SumsWordEy = 4;
  localparam int unsigned SumsWordHt = 5;
  localparam int unsigned SumsWordMhtx = 6;
  localparam int unsigned SumsWordMhty = 7;
  localparam int unsigned SumsJetCountLsb = 13;
  localparam int unsigned SumsHtCountLsb = 20;

  // ---------------------------------------------------------------------------
  // DI-TAU EXCHANGE
  // ---------------------------------------------------------------------------

  // Exchange frame class, in priority order. Playback and bank frames are
  // unusable without being bad frames.
  typedef enum logic [2:0] {
    ExchGood     = 3'd0,
    ExchWindow   = 3'd1,
    ExchFraming  = 3'd2,
    ExchCrc      = 3'd3,
    ExchId       = 3'd4,
    ExchBx       = 3'd5,
    ExchPlayback = 3'd6,
    ExchBank     = 3'd7
  } dtau_exch_class_e;

  // Verdict of one lane on one crossing's frame
  typedef struct packed {
    dtau_link_state_e state;  // state in which the frame was taken
    dtau_exch_class_e cls;
    logic             used;
  } dtau_exch_result_t;

  // Source of a pair leg, in tau word bits [1:0]
  typedef enum logic [1:0] {
    SourceNone  = 2'd0,
    SourceOwn   = 2'd1,
    SourceBelow = 2'd2,
    SourceAbove = 2'd3
  } dtau_leg_source_e;

  localparam int unsigned LegSourceLsb = 0;
  localparam int unsigned Dr2Bits = 11;  // exact for any eta field
  localparam int unsigned Dr2LimitBits = 10;
  localparam int unsigned PairCountBits = 9;  // at most 354
  localparam int unsigned MergeEtaReach = 1;  // merge reach, eta; phi reach is MergeRows
  localparam int unsigned CrossEtaReach = 2;  // two merged legs of two regions
  localparam int unsigned CrossPhiReach = 4;

  // Pair rule registers of one bank
  typedef struct packed {
    logic [CalEtBits-1:0]    thr;       // both legs above
    logic [1:0]              wp_lead;   // bit 0 loose, bit 1 tight required
    logic [1:0]              wp_sub;
    logic [Dr2LimitBits-1:0] dr2_min;
    logic [Dr2LimitBits-1:0] dr2_max;
  } dtau_pair_rule_t;

  // Di-tau frame words
  localparam int unsigned DitauWordStatus = 5;
  localparam int unsigned DitauWordLead = 6;
  localparam int unsigned DitauWordSub = 7;
  localparam int unsigned DitauWordSummary = 8;
  localparam int unsigned DitauStatusBits = 8;  // per lane in the status word
  localparam int unsigned DitauDr2Lsb = 16;  // summary: count [8:0], DR2 [26:16]

  // ---------------------------------------------------------------------------
  // STATUS TO THE REGISTER BLOCK
  // ---------------------------------------------------------------------------

  // Exchange lane status, event bits as for the input lanes
  typedef struct packed {
    dtau_link_state_e state;
    dtau_exch_class_e last_cls;     // class of the last frame taken
    logic             masked;       // mask bit of the crossing the events belong to
    logic             ev_window;
    logic             ev_framing;
    logic             ev_crc;
    logic             ev_id;
    logic             ev_bx;
    logic             ev_playback;
    logic             ev_bank;
    logic             ev_down;      // left UP for DOWN, not by relock
  } dtau_exch_status_t;

  // Event bits are one-cycle pulses, one per counted frame or check
  typedef struct packed {
    dtau_link_state_e state;
    logic             out_of_window;  // result of the last BX 0 check
    logic             masked;         // mask bit of the crossing the events belong to
    logic             ev_crc;
    logic             ev_framing;
    logic             ev_id;
    logic             ev_bx;
    logic             ev_window;      // out of window at a BX 0 check
    logic             ev_down;        // left UP for DOWN, not by relock
  } dtau_lane_status_t;

  typedef struct packed {
    logic                 locked;
    logic                 bx_start;        // locked, local phase 0
    logic                 running;         // release timeline running
    logic                 ev_bc0_error;    // misplaced or missing bc0_i
    logic [OrbitBits-1:0] orbit;           // local orbit counter
    logic                 commit_pending;
    logic                 active_bank;
  } dtau_timing_status_t;

  typedef struct packed {
    logic        init_done;
    logic        ev_sec;       // corrected error, one pulse per event
    logic        ev_ded;       // uncorrectable error, one pulse per event
    logic        cap_valid;    // capture data of this ev_ded
    logic [LutCodeBits-1:0] cap_lut;  // 0 cal, 1 iso, 2 pile-up, 3 shape, 4 H/E, 5 jet
    logic        cap_bank;
    logic [1:0]  cap_replica;
    logic [10:0] cap_addr;
  } dtau_lut_status_t;

  // Dropped candidates of one crossing
  typedef struct packed {
    logic                     valid;
    logic [SeedCountBits-1:0] presort;
    logic [4:0]               sort;
  } dtau_drop_t;

  // ---------------------------------------------------------------------------
  // READOUT
  // ---------------------------------------------------------------------------

  localparam int unsigned EventNumBits = 24;
  localparam int unsigned ReadoutLinks = 8;  // output links stored per crossing
  localparam int unsigned ReadoutRows = 5;  // word pairs 0-1, 2-3, 4-5, 6-7, 8 and spare
  localparam int unsigned ReadoutWords = 9;  // words 0-8 of each link
  localparam int unsigned PairDataBits = 2 * WordBits;
  localparam int unsigned PairCodeBits = 72;  // SECDED of one word pair
  localparam int unsigned ReadoutRowBits = ReadoutLinks * PairCodeBits;
  localparam int unsigned FragmentWords = 77;
  localparam int unsigned HeaderOnlyWords = 5;
  localparam int unsigned FragmentCountBits = 16;
  localparam logic [7:0] FragmentMarker = 8'hA5;
  localparam int unsigned ReadoutLatency = 24;  // L1A to fragment word 0
  localparam int unsigned ReadoutSkewLinks = 8;  // links 0-5 delayed to link 7
  localparam int unsigned ReadoutSkewSums = 3;  // link 6 delayed to link 7
  localparam int unsigned L1aLatBits = 10;
  localparam int unsigned L1aLatMin = 6;  // legal for some release latency
  localparam int unsigned L1aLatReset = 20;
  localparam int unsigned OccBits = 6;  // occupancies and thresholds, up to 32
  localparam int unsigned ReadoutCountBits = 16;

  // Row p of a stored crossing: pair p of link k in bits [72k+71:72k]
  typedef logic [ReadoutRowBits-1:0] dtau_readout_row_t;

  // DAQ port word
  typedef struct packed {
    logic [WordBits-1:0] data;
    logic                valid;
    logic                sof;  // fragment header
    logic                eof;  // fragment CRC word
  } dtau_daq_t;

  // READOUT_CTRL
  typedef struct packed {
    logic [OccBits-1:0]    busy_off;
    logic [OccBits-1:0]    busy_on;
    logic [L1aLatBits-1:0] l1a_lat;
    logic                  enable;
  } dtau_readout_ctrl_t;

  // Fragment header flags
  typedef struct packed {
    logic not_sync;   // no ECR since reset
    logic gap;        // lost or skipped L1As before this one
    logic truncated;  // payload full at the L1A
    logic no_data;    // accepted crossing not recorded
  } dtau_frag_flags_t;

  // One queued fragment
  typedef struct packed {
    logic [EventNumBits-1:0]    event_num;
    logic [BxBits-1:0]       bx;
    logic [OrbitBits-1:0]    orbit;
    logic [RegionIdBits-1:0] region_id;
    dtau_frag_flags_t        flags;
  } dtau_frag_desc_t;

  // Readout state and one-cycle events for the register block
  typedef struct packed {
    logic [OccBits-1:0]   payload_occ;
    logic [OccBits-1:0]   desc_occ;
    logic [OccBits-1:0]   payload_high;
    logic [OccBits-1:0]   desc_high;
    logic                 busy;
    logic                 not_sync;
    logic                 gap_pending;
    logic [EventNumBits-1:0] next_event;
    logic                 ev_l1a;        // every L1A taken
    logic                 ev_sent;       // cycle after the fragment CRC word handshake
    logic                 ev_truncated;
    logic                 ev_lost;
    logic                 ev_no_data;
    logic                 ev_skipped;
    logic                 ev_sec;        // pair corrected at the sender
    logic                 ev_ded;        // uncorrectable pair at the sender
    logic                 ev_strobe;     // l1a_i or ecr_i out of phase 0
  } dtau_readout_status_t;

  // ---------------------------------------------------------------------------
  // AXI4-LITE
  // ---------------------------------------------------------------------------

  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlvErr = 2'b10;

  typedef struct packed {
    logic [31:0] awaddr;
    logic [2:0]  awprot;
    logic        awvalid;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
    logic        wvalid;
    logic        bready;
    logic [31:0] araddr;
    logic [2:0]  arprot;
    logic        arvalid;
    logic        rready;
  } dtau_axil_req_t;

  typedef struct packed {
    logic        awready;
    logic        wready;
    logic [1:0]  bresp;
    logic        bvalid;
    logic        arready;
    logic [31:0] rdata;
    logic [1:0]  rresp;
    logic        rvalid;
  } dtau_axil_rsp_t;

  // ---------------------------------------------------------------------------
  // REGISTER WINDOW ACCESS (register block to LUT and spy units)
  // ---------------------------------------------------------------------------

  // The request is held until done; done carries read data and the error bit.
  typedef struct packed {
    logic        valid;
    logic        write;
    logic        active;  // read the active bank instead of the shadow bank
    logic [15:0] addr;    // word address inside the window
    logic [31:0] wdata;
  } dtau_win_req_t;

  typedef struct packed {
    logic        done;
    logic        error;
    logic [31:0] rdata;
  } dtau_win_rsp_t;

  // ---------------------------------------------------------------------------
  // REGISTER MAP (byte addresses)
  // ---------------------------------------------------------------------------

  localparam int unsigned AddrBits = 18;
  localparam logic [AddrBits-1:0] RegId = 18'h00000;
  localparam logic [AddrBits-1:0] RegCaps = 18'h00004;
  localparam logic [AddrBits-1:0] RegCtrl = 18'h00008;
  localparam logic [AddrBits-1:0] RegStatus = 18'h0000C;
  localparam logic [AddrBits-1:0] RegOrbitLen = 18'h00010;
  localparam logic [AddrBits-1:0] RegReleaseLat = 18'h00014;
  localparam logic [AddrBits-1:0] RegSeedThr = 18'h00018;
  localparam logic [AddrBits-1:0] RegNttThr = 18'h0001C;
  localparam logic [AddrBits-1:0] RegLinkMask0 = 18'h00020;
  localparam logic [AddrBits-1:0] RegLinkMask1 = 18'h00024;
  localparam logic [AddrBits-1:0] RegOrbitCount = 18'h00028;
  localparam logic [AddrBits-1:0] RegErrSticky = 18'h00030;
  localparam logic [AddrBits-1:0] RegIrqEnable = 18'h00034;
  localparam logic [AddrBits-1:0] RegLutStatus = 18'h00038;
  localparam logic [AddrBits-1:0] RegLutCommit = 18'h0003C;
  localparam logic [AddrBits-1:0] RegLutErrCount = 18'h00040;
  localparam logic [AddrBits-1:0] RegLutErrCapture = 18'h00044;
  localparam logic [AddrBits-1:0] RegDropCount = 18'h00048;
  localparam logic [AddrBits-1:0] RegSpyCtrl = 18'h0004C;
  localparam logic [AddrBits-1:0] RegEgThr = 18'h00050;
  localparam logic [AddrBits-1:0] RegEgDropCount = 18'h00054;
  localparam logic [AddrBits-1:0] RegJetThr = 18'h00058;
  localparam logic [AddrBits-1:0] RegJetDropCount = 18'h0005C;
  localparam logic [AddrBits-1:0] RegSumThr = 18'h00060;
  localparam logic [AddrBits-1:0] RegHtThr = 18'h00064;
  localparam logic [AddrBits-1:0] RegRegionId = 18'h00068;
  localparam logic [AddrBits-1:0] RegExchId = 18'h0006C;
  localparam logic [AddrBits-1:0] RegExchMask = 18'h00070;
  localparam logic [AddrBits-1:0] RegDitauThr = 18'h00074;
  localparam logic [AddrBits-1:0] RegDitauWp = 18'h00078;
  localparam logic [AddrBits-1:0] RegDitauDr2 = 18'h0007C;
  localparam logic [AddrBits-1:0] RegSumCoef = 18'h00080;  // + 4 * core row
  localparam logic [AddrBits-1:0] RegReadoutCtrl = 18'h000A0;
  localparam logic [AddrBits-1:0] RegReadoutStatus = 18'h000A4;
  localparam logic [AddrBits-1:0] RegReadoutEvent = 18'h000A8;
  localparam logic [AddrBits-1:0] RegReadoutL1aCount = 18'h000AC;
  localparam logic [AddrBits-1:0] RegReadoutLossCount = 18'h000B0;
  localparam logic [AddrBits-1:0] RegReadoutSkipCount = 18'h000B4;
  localparam logic [AddrBits-1:0] RegReadoutEccCount = 18'h000B8;
  localparam logic [AddrBits-1:0] RegLinkStatus = 18'h00100;  // + 4 * link
  localparam logic [AddrBits-1:0] RegExchStatus = 18'h00200;  // + 8 * lane
  localparam logic [AddrBits-1:0] RegExchCount = 18'h00204;  // + 8 * lane
  localparam logic [AddrBits-1:0] WinCalShadow = 18'h01000;
  localparam logic [AddrBits-1:0] WinIsoShadow = 18'h02000;
  localparam logic [AddrBits-1:0] WinPileupShadow = 18'h04000;
  localparam logic [AddrBits-1:0] WinCalActive = 18'h05000;
  localparam logic [AddrBits-1:0] WinIsoActive = 18'h06000;
  localparam logic [AddrBits-1:0] WinPileupActive = 18'h08000;
  localparam logic [AddrBits-1:0] WinEgShapeShadow = 18'h0A000;
  localparam logic [AddrBits-1:0] WinEgShapeActive = 18'h0C000;
  localparam logic [AddrBits-1:0] WinEgHoeShadow = 18'h0E000;
  localparam logic [AddrBits-1:0] WinEgHoeActive = 18'h0F000;
  localparam logic [AddrBits-1:0] WinJetShadow = 18'h10000;
  localparam logic [AddrBits-1:0] WinJetActive = 18'h11000;
  localparam logic [AddrBits-1:0] WinSpy = 18'h20000;

  localparam logic [31:0] IdValue = 32'h4454_4155;  // "DTAU"

  // Sticky error bits
  localparam int unsigned ErrBc0 = 0;
  localparam int unsigned ErrCrc = 1;
  localparam int unsigned ErrFraming = 2;
  localparam int unsigned ErrLinkId = 3;
  localparam int unsigned ErrBx = 4;
  localparam int unsigned ErrWindow = 5;
  localparam int unsigned ErrLinkDown = 6;
  localparam int unsigned ErrLutDed = 7;
  localparam int unsigned ErrOverflow = 8;
  localparam int unsigned ErrExchCrc = 9;
  localparam int unsigned ErrExchFraming = 10;
  localparam int unsigned ErrExchId = 11;
  localparam int unsigned ErrExchBx = 12;
  localparam int unsigned ErrExchWindow = 13;
  localparam int unsigned ErrExchDown = 14;
  localparam int unsigned ErrExchUnusable = 15;
  localparam int unsigned ErrReadoutLost = 16;
  localparam int unsigned ErrReadoutStrobe = 17;
  localparam int unsigned ErrReadoutDed = 18;
  localparam int unsigned ErrBits = 19;

  // ---------------------------------------------------------------------------
  // LINK TEST
  // ---------------------------------------------------------------------------

  localparam int unsigned PrbsStateBits = 31;
  localparam int unsigned PrbsWordBits = 32;
  localparam int unsigned PrbsLockRun = 8;  // matching words to lock
  localparam int unsigned PrbsLossRun = 16;  // errored words in a row to lose lock
  localparam int unsigned PrbsErrorBits = 32;
  localparam int unsigned PrbsWordCountBits = 48;
  localparam int unsigned PrbsLossBits = 8;

  // Word 0 after reset: bits b(0) to b(30) all 1, b(31) = 0
  localparam logic [PrbsWordBits-1:0] PrbsSeedWord = 32'h7FFF_FFFF;

  typedef enum logic [1:0] {
    PrbsOff    = 2'd0,
    PrbsSearch = 2'd1,
    PrbsLocked = 2'd2
  } dtau_prbs_state_e;

  typedef struct packed {
    dtau_prbs_state_e               state;
    logic [PrbsLossBits-1:0]        losses;
    logic [PrbsErrorBits-1:0]       errors;
    logic [PrbsWordCountBits-1:0]   words;
  } dtau_prbs_status_t;

  // The word that follows a pattern word whose bits 31 to 1 are given, by
  // b(i) = b(i - 28) xor b(i - 31) with bit 0 the earliest bit of a word.
  function automatic logic [PrbsWordBits-1:0] prbs_next_word(
      input logic [PrbsStateBits-1:0] state);
    logic [PrbsWordBits-1:0] word;
    for (int unsigned i = 0; i < PrbsWordBits; i++) begin
      word[i] = ((i + 3 < PrbsStateBits) ? state[i+3] : word[i+3-PrbsStateBits])
              ^ ((i < PrbsStateBits) ? state[i] : word[i-PrbsStateBits]);
    end
    return word;
  endfunction

endpackage
