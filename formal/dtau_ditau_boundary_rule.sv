module dtau_ditau_boundary_rule (
    input logic [31:0]               below_i,  // own tau of the region below
    input logic [31:0]               above_i,  // own tau of the region above
    input dtau_pkg::dtau_pair_rule_t rule_i
);

  import dtau_pkg::*;
  import dtau_ditau_rule_pkg::*;

  // TAUS IN THE CORE
  always_comb begin
    if (below_i[CandValidBit]) begin
      below_in_core : assume (int'(below_i[CandPhiLsb+:PhiIdxBits]) < CoreRows);
    end
    if (above_i[CandValidBit]) begin
      above_in_core : assume (int'(above_i[CandPhiLsb+:PhiIdxBits]) < CoreRows);
    end
  end

  // OWNERSHIP
  // The region below tests the pair with the tau above on an upper lane,
  // the region above with the tau below on a lower lane.
  always_comb begin
    pair_owned_once :
    assert (2'(qualifies(below_i, above_i, 2'd3, rule_i)) + 2'(qualifies(above_i, below_i, 2'd2, rule_i))
            == 2'(boundary_qualifies(below_i, above_i, rule_i)));
  end

endmodule
