module dtau_exch_unused_cut #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned NumOut = Cfg.NumOut,
    localparam int unsigned Pairs = Cfg.NumOut / 2,
    localparam int unsigned Testers = Cfg.NumOut - 1,
    localparam int unsigned Lanes = dtau_pkg::NumExchLanes
) (
    input logic                                                               rst_ni,
    input logic [Lanes-1:0]                                                   replace_i,
    input logic [Pairs-1:0]                                                   fold_sel,
    input logic [1:0][Lanes-1:0][NumOut-1:0]                                  lane_pass_q,
    input logic [1:0][Lanes-1:0][NumOut-1:0][dtau_pkg::Dr2Bits-1:0]           lane_dr2_q,
    input logic [1:0][Testers-1:0]                                            own_pass_q,
    input logic [1:0][Testers-1:0][dtau_pkg::Dr2Bits-1:0]                     own_dr2_q
);

  // PAIR RESULTS OF BOTH FINDERS
  // The results are cut free. A result depends only on the own taus, the
  // rule and the word of its own lane, so both finders agree on the own
  // pairs and on every lane whose words are the same.
  always_comb begin
    if (rst_ni && fold_sel != '0) begin
      own_results_agree : assume (own_pass_q[0] == own_pass_q[1] && own_dr2_q[0] == own_dr2_q[1]);
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always_comb begin
      if (rst_ni && fold_sel != '0 && !replace_i[lane]) begin
        lane_results_agree :
        assume (lane_pass_q[0][lane] == lane_pass_q[1][lane] &&
                lane_dr2_q[0][lane] == lane_dr2_q[1][lane]);
      end
    end
  end

endmodule
