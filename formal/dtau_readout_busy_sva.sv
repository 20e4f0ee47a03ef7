module dtau_readout_busy_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           l1a_i,
    input dtau_pkg::dtau_readout_ctrl_t   ctrl_i,
    input logic                           busy_o,
    input dtau_pkg::dtau_readout_status_t status_o,
    input logic                           sent,
    input logic                           sent_data
);

  import dtau_pkg::*;

  localparam int unsigned Slots = Cfg.DerandFragments;
  localparam int unsigned Reaction = Cfg.BusyReaction;
  localparam int unsigned Window = CyclesPerBx * Reaction;

  default clocking @(posedge clk_i);
  endclocking

  // TIMING SYSTEM HISTORY
  // The claim holds only while the timing system has kept its rule since
  // reset, so a broken rule turns the checks below off until the next reset.
  logic busy_q;
  int   since_rise_q;
  int   since_l1a_q;
  int   since_rise;
  logic broken;
  logic kept_q;

  assign since_rise = (busy_o && !busy_q) ? 0 : since_rise_q;
  assign broken = (l1a_i && (since_l1a_q < CyclesPerBx - 1 || (busy_o && since_rise >= Window)))
      || ctrl_i.busy_on == '0 || 32'(ctrl_i.busy_on) > Slots - Reaction
      || ctrl_i.busy_off == '0 || ctrl_i.busy_off > ctrl_i.busy_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b1;
      since_rise_q <= 0;
      since_l1a_q  <= CyclesPerBx - 1;
      kept_q       <= 1'b1;
    end else begin
      busy_q       <= busy_o;
      since_rise_q <= busy_o ? since_rise + 1 : 0;
      since_l1a_q  <= l1a_i ? 0 : since_l1a_q + 1;
      kept_q       <= kept_q && !broken;
    end
  end

  // PROPERTIES
  no_truncation :
  assert property (disable iff (!rst_ni) kept_q |-> !status_o.ev_truncated);

  no_loss :
  assert property (disable iff (!rst_ni) kept_q |-> !status_o.ev_lost);

  sent_was_queued :
  assert property (disable iff (!rst_ni) sent |-> status_o.desc_occ != '0);

  sent_data_was_queued :
  assert property (disable iff (!rst_ni) sent && sent_data |-> status_o.payload_occ != '0);

  sent_no_data_was_queued :
  assert property (disable iff (!rst_ni)
      sent && !sent_data |-> status_o.payload_occ < status_o.desc_occ);

endmodule
