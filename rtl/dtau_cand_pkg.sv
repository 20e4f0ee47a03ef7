// Candidate types and helpers shared by calibration, sort, decisions and framing.
package dtau_cand_pkg;

  import dtau_pkg::*;

  // Calibrated candidate, one per pre-sort slot
  typedef struct packed {
    logic                  valid;
    logic [CalEtBits-1:0]  et;
    logic [EtaIdxBits-1:0] eta;
    logic [PhiIdxBits-1:0] phi;
    logic [3:0]            ieta_bin;
    logic [IsoBits-1:0]    iso;
    logic                  q_lut;
    logic                  q_merged;
    logic                  q_window;
    logic                  q_core;
  } dtau_cand_t;

  // E/gamma candidate, one per pre-sort slot
  typedef struct packed {
    logic                   valid;
    logic [RawEtBits-1:0]   et;         // cluster ET
    logic [EtaIdxBits-1:0]  eta;
    logic [PhiIdxBits-1:0]  phi;
    logic [3:0]             ieta_bin;
    logic [EgShapeBits-1:0] shape;
    logic [HoeBits-1:0]     hoe;
    logic                   fg;
    logic                   q_merged;
    logic                   q_cluster;
  } dtau_eg_cand_t;

  // The e/gamma fields of a kept seed. The tau fields stay with calibration.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dtau_eg_cand_t eg_cand_of(dtau_cluster_t clus);
    /* verilator lint_on UNUSEDSIGNAL */
    dtau_eg_cand_t cand;
    cand.valid     = clus.valid;
    cand.et        = clus.eg_et;
    cand.eta       = clus.eta;
    cand.phi       = clus.phi;
    cand.ieta_bin  = clus.ieta_bin;
    cand.shape     = clus.eg_shape;
    cand.hoe       = clus.hoe;
    cand.fg        = clus.fg;
    cand.q_merged  = clus.shape[1];
    cand.q_cluster = clus.eg_q_cluster;
    return cand;
  endfunction

  // Per-crossing LUT event flags of the summary word on link 1. On link 3 the
  // shape and H/E events take the calibration and isolation places.
  typedef struct packed {
    logic pu_ded;
    logic pu_sec;
    logic iso_ded;
    logic iso_sec;
    logic cal_ded;
    logic cal_sec;
  } dtau_lut_events_t;

  // Header of an output frame, link index 0. The link validity and the
  // invalid flag come from dtau_frame_words, which knows the build's links.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordBits-1:0] out_header(
      dtau_tag_t tag, logic [MaxLinks-1:0] link_valid, logic link_invalid, logic overflow,
      dtau_out_kind_e kind);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [WordBits-1:0] header;
    header                                = '0;
    header[HdrBxLsb+:BxBits]              = tag.bx;
    header[HdrBc0Bit]                     = tag.bc0;
    header[OutHdrMaskLsb+:4]              = link_valid[35:32];
    header[OutHdrOverflowBit]             = overflow;
    header[OutHdrBankBit]                 = tag.bank;
    header[OutHdrInitBit]                 = tag.lut_ready;
    header[OutHdrInvalidBit]              = link_invalid;
    header[OutHdrKindLsb+:OutKindBits]    = kind;
    header[OutHdrRegionLsb+:RegionIdBits] = tag.region_id;
    header[OutHdrPlaybackBit]             = tag.playback;
    return header;
  endfunction

  // Init flag, error events of one cycle and first capture of one LUT
  typedef struct packed {
    logic        init_done;
    logic [7:0]  sec_count;
    logic [7:0]  ded_count;
    logic        cap_valid;
    logic        cap_bank;
    logic [1:0]  cap_replica;
    logic [10:0] cap_addr;
  } dtau_lut_report_t;

  // Number of table entries at or below the value
  function automatic logic [CompEtBits-1:0] compress_et(logic [RawEtBits-1:0] value);
    logic [CompEtBits-1:0] count;
    count = '0;
    for (int step = 0; step < CompEtSteps; step++) begin
      if (value >= CompEtTable[step]) count = count + 1'b1;
    end
    return count;
  endfunction

  // The thresholds ascend, so the compares form a thermometer code and the
  // count is the position of its top edge. That avoids a chain of 31 adds.
  function automatic logic [JetCompBits-1:0] compress_jet_et(logic [JetEtBits-1:0] value);
    logic [ JetCompSteps:0] above;
    logic [JetCompBits-1:0] count;
    above = '0;
    for (int step = 0; step < JetCompSteps; step++) begin
      above[step] = value >= JetCompTable[step];
    end
    count = '0;
    for (int step = 0; step < JetCompSteps; step++) begin
      if (above[step] ^ above[step+1]) count = count | JetCompBits'(step + 1);
    end
    return count;
  endfunction

endpackage
