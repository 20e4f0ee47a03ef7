module dtau_exch_unused_props (
    input logic                                                           clk_i,
    input logic                                                           rst_ni,
    input logic [dtau_pkg::NumExchLanes-1:0]                              lane_used_i,
    input logic [dtau_pkg::NumExchLanes-1:0]                              replace_i,
    input logic [                       1:0]                              pair_valid,
    input logic [                       1:0][                       31:0] lead,
    input logic [                       1:0][                       31:0] sub,
    input logic [                       1:0][dtau_pkg::PairCountBits-1:0] count,
    input logic [                       1:0][      dtau_pkg::Dr2Bits-1:0] dr2
);

  // The replaced lanes are chosen once for the whole trace.
  logic [dtau_pkg::NumExchLanes-1:0] replace_q;

  always_ff @(posedge clk_i) begin
    replace_q <= replace_i;
  end

  always_comb begin
    if (rst_ni) begin
      replaced_lanes_fixed : assume (replace_i == replace_q);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && pair_valid[0] && (replace_i & lane_used_i) == '0) begin
      unused_lane_no_effect :
      assert (pair_valid[1] && lead[0] == lead[1] && sub[0] == sub[1] &&
                                      count[0] == count[1] && dr2[0] == dr2[1]);
    end
  end

endmodule
