module dtau_readout_busy_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           l1a_i,
    input dtau_pkg::dtau_readout_ctrl_t   ctrl_i,
    input logic                           busy_o,
    input dtau_pkg::dtau_readout_status_t status_o
);

  import dtau_pkg::*;

  localparam int unsigned Slots = Cfg.DerandFragments;
  localparam int unsigned Reaction = Cfg.BusyReaction;
  localparam int unsigned Window = CyclesPerBx * Reaction;  // 10K cycles after the rise
  localparam int unsigned WindowBits = $clog2(Window + 1);
  localparam int unsigned SpacingBits = $clog2(CyclesPerBx);

  // TIMING SYSTEM HISTORY
  logic                   busy_q;
  logic [ WindowBits-1:0] since_rise_q;  // cycles since busy_o rose, while it stays high
  logic [SpacingBits-1:0] since_l1a_q;  // cycles since the last strobe, up to a crossing
  logic [ WindowBits-1:0] since_rise;

  assign since_rise = (busy_o && !busy_q) ? '0 : since_rise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b1;
      since_rise_q <= '0;
      since_l1a_q  <= SpacingBits'(CyclesPerBx - 1);
    end else begin
      busy_q <= busy_o;
      if (!busy_o) begin
        since_rise_q <= '0;
      end else if (since_rise != WindowBits'(Window)) begin
        since_rise_q <= since_rise + 1'b1;
      end else begin
        since_rise_q <= since_rise;
      end
      if (l1a_i) begin
        since_l1a_q <= '0;
      end else if (since_l1a_q != SpacingBits'(CyclesPerBx - 1)) begin
        since_l1a_q <= since_l1a_q + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // The register refuses other thresholds. ENABLE and both thresholds are
  // otherwise free in every cycle, so software may write them at any time.
  always_comb begin
    if (rst_ni) begin
      busy_on_legal : assume (ctrl_i.busy_on != '0 && 32'(ctrl_i.busy_on) <= Slots - Reaction);
      busy_off_legal : assume (ctrl_i.busy_off != '0 && ctrl_i.busy_off <= ctrl_i.busy_on);
      if (l1a_i) begin
        one_l1a_per_crossing : assume (since_l1a_q == SpacingBits'(CyclesPerBx - 1));
        reaction_rule : assume (!busy_o || since_rise < WindowBits'(Window));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      no_truncation : assert (!status_o.ev_truncated);
      no_loss : assert (!status_o.ev_lost);
    end
  end

endmodule
