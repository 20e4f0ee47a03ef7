// Candidate types and helpers shared by calibration, sort, isolation and framing.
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

  // Per-crossing LUT event flags of the summary word on link 1
  typedef struct packed {
    logic pu_ded;
    logic pu_sec;
    logic iso_ded;
    logic iso_sec;
    logic cal_ded;
    logic cal_sec;
  } dtau_lut_events_t;

  localparam int unsigned SortKeyBits = 1 + CalEtBits + PhiIdxBits + EtaIdxBits;

  // Number of table entries at or below the value
  function automatic logic [CompEtBits-1:0] compress_et(logic [RawEtBits-1:0] value);
    logic [CompEtBits-1:0] count;
    count = '0;
    for (int step = 0; step < CompEtSteps; step++) begin
      if (value >= CompEtTable[step]) count = count + 1'b1;
    end
    return count;
  endfunction

  // Greater key ranks first: higher ET, then lower phi, then lower eta. An
  // empty slot has key 0 and never outranks a valid one.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SortKeyBits-1:0] sort_key(dtau_cand_t cand);
    /* verilator lint_on UNUSEDSIGNAL */
    return cand.valid ? {1'b1, cand.et, ~cand.phi, ~cand.eta} : '0;
  endfunction

endpackage
