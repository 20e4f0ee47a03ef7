package dtau_ditau_rule_pkg;

  import dtau_pkg::*;

  localparam int CoreRows = int'(core_rows(CfgBuild));

  // Eta and relative phi fit 8 signed bits, and DR2 of any eta field and
  // phi difference fits 12 bits.
  typedef logic signed [7:0] position_t;
  typedef logic [11:0] square_t;

  // FIELDS AND KEYS
  function automatic logic [11:0] et_of(logic [31:0] word);
    return word[30:19];
  endfunction

  function automatic position_t eta_of(logic [31:0] word);
    return position_t'({3'b000, word[18:14]});
  endfunction

  function automatic position_t phi_of(logic [31:0] word, logic [1:0] source);
    position_t phi;
    phi = position_t'({5'b00000, word[13:11]});
    if (source == 2'd2) phi -= position_t'(CoreRows);
    if (source == 2'd3) phi += position_t'(CoreRows);
    return phi;
  endfunction

  function automatic bit key_above(logic [31:0] first, logic [1:0] first_source,
                                   logic [31:0] second, logic [1:0] second_source);
    if (et_of(first) != et_of(second)) return et_of(first) > et_of(second);
    if (phi_of(first, first_source) != phi_of(second, second_source)) begin
      return phi_of(first, first_source) < phi_of(second, second_source);
    end
    return eta_of(first) < eta_of(second);
  endfunction

  function automatic position_t magnitude(position_t difference);
    return difference < 0 ? -difference : difference;
  endfunction

  function automatic square_t distance(logic [31:0] lead, logic [31:0] sub, logic [1:0] source);
    square_t deta;
    square_t dphi;
    deta = square_t'(magnitude(eta_of(lead) - eta_of(sub)));
    dphi = square_t'(magnitude(phi_of(lead, 2'd1) - phi_of(sub, source)));
    return deta * deta + dphi * dphi;
  endfunction

  // PAIR RULE
  function automatic bit qualifies_at(logic [31:0] lead, logic [31:0] sub, logic [1:0] source,
                                      dtau_pair_rule_t rule, square_t dr2);
    position_t deta;
    position_t dphi;
    bit        lead_wp;
    bit        sub_wp;
    bit        both_merged;
    deta = magnitude(eta_of(lead) - eta_of(sub));
    dphi = magnitude(phi_of(lead, 2'd1) - phi_of(sub, source));
    lead_wp = (!rule.wp_lead[0] || lead[9]) && (!rule.wp_lead[1] || lead[10]);
    sub_wp = (!rule.wp_sub[0] || sub[9]) && (!rule.wp_sub[1] || sub[10]);
    both_merged = source != 2'd1 && lead[7] && sub[7];
    return lead[31] && sub[31] && et_of(
        lead
    ) > rule.thr && et_of(
        sub
    ) > rule.thr && lead_wp && sub_wp && key_above(
        lead, 2'd1, sub, source
    ) && (deta > 1 || dphi > 2) && (!both_merged || deta > 2 || dphi > 4) &&
        dr2 >= square_t'(rule.dr2_min) && dr2 <= square_t'(rule.dr2_max);
  endfunction

  function automatic bit qualifies(logic [31:0] lead, logic [31:0] sub, logic [1:0] source,
                                   dtau_pair_rule_t rule);
    return qualifies_at(lead, sub, source, rule, distance(lead, sub, source));
  endfunction

  // Sub-leading key first, then leading key
  function automatic bit ranks_above(logic [31:0] lead, logic [31:0] sub, logic [1:0] source,
                                     logic [31:0] other_lead, logic [31:0] other_sub,
                                     logic [1:0] other_source);
    if (key_above(sub, source, other_sub, other_source)) return 1'b1;
    if (key_above(other_sub, other_source, sub, source)) return 1'b0;
    return key_above(lead, 2'd1, other_lead, 2'd1);
  endfunction

  function automatic logic [31:0] leg(logic [31:0] word, logic [1:0] source);
    return {word[31:2], source};
  endfunction

  function automatic logic [1:0] lane_source(int lane);
    return lane < NumExchLanes / 2 ? 2'd2 : 2'd3;
  endfunction

  // PAIR RULE ACROSS A BOUNDARY
  // Phi counts from the first core row of the region below, so a tau of the
  // region above sits CoreRows higher. The leg with the greater key leads.
  function automatic bit boundary_qualifies(logic [31:0] below, logic [31:0] above,
                                            dtau_pair_rule_t rule);
    int below_phi;
    int above_phi;
    int deta;
    int dphi;
    int distance;
    bit below_leads;
    logic [31:0] lead;
    logic [31:0] sub;
    below_phi = int'(below[CandPhiLsb+:PhiIdxBits]);
    above_phi = int'(above[CandPhiLsb+:PhiIdxBits]) + CoreRows;
    if (below[CandEtLsb+:CalEtBits] != above[CandEtLsb+:CalEtBits]) begin
      below_leads = below[CandEtLsb+:CalEtBits] > above[CandEtLsb+:CalEtBits];
    end else if (below_phi != above_phi) begin
      below_leads = below_phi < above_phi;
    end else begin
      below_leads = below[CandEtaLsb+:EtaIdxBits] < above[CandEtaLsb+:EtaIdxBits];
    end
    lead = below_leads ? below : above;
    sub = below_leads ? above : below;
    deta = int'(below[CandEtaLsb+:EtaIdxBits]) - int'(above[CandEtaLsb+:EtaIdxBits]);
    dphi = above_phi - below_phi;
    deta = deta < 0 ? -deta : deta;
    distance = deta * deta + dphi * dphi;
    return lead[CandValidBit] && sub[CandValidBit] &&
        lead[CandEtLsb+:CalEtBits] > rule.thr && sub[CandEtLsb+:CalEtBits] > rule.thr &&
        (rule.wp_lead & ~{lead[CandTightBit], lead[CandLooseBit]}) == 0 &&
        (rule.wp_sub & ~{sub[CandTightBit], sub[CandLooseBit]}) == 0 &&
        (deta > 1 || dphi > 2) &&
        (!(lead[CandQMergedBit] && sub[CandQMergedBit]) || deta > 2 || dphi > 4) &&
        distance >= int'(rule.dr2_min) && distance <= int'(rule.dr2_max);
  endfunction

endpackage
