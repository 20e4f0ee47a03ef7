// Control, shadowed configuration and sticky error registers of the register block.
module dtau_csr_regs
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [WordBits-1:0] write_data_i,
    input logic ctrl_write_i,
    input logic orbit_len_write_i,
    input logic release_lat_write_i,
    input logic commit_write_i,
    input logic irq_enable_write_i,
    input logic sticky_write_i,
    input logic seed_thr_write_i,
    input logic ntt_thr_write_i,
    input logic eg_thr_write_i,
    input logic jet_thr_write_i,
    input logic sum_thr_write_i,
    input logic ht_thr_write_i,
    input logic sum_coef_write_i,
    input logic [$clog2(MaxCoreRows)-1:0] sum_coef_row_i,
    input logic link_mask0_write_i,
    input logic link_mask1_write_i,
    input logic ditau_thr_write_i,
    input logic ditau_wp_write_i,
    input logic ditau_dr2_write_i,
    input logic shadow_i,  // bank software writes
    // verilator lint_off UNUSEDSIGNAL
    // Only the error events are used here.
    input dtau_timing_status_t timing_status_i,
    input dtau_lane_status_t [Cfg.NumLinks-1:0] lane_status_i,
    input dtau_exch_status_t [NumExchLanes-1:0] exch_status_i,
    input dtau_lut_status_t lut_status_i,
    // verilator lint_on UNUSEDSIGNAL
    input dtau_drop_t drop_i,
    // verilator lint_off UNUSEDSIGNAL
    // The e/gamma pre-sort count repeats the tau one and jets have no pre-sort.
    input dtau_drop_t eg_drop_i,
    input dtau_drop_t jet_drop_i,
    // Only the lost, strobe and uncorrectable events are used here.
    input dtau_readout_status_t readout_status_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [OrbitLenBits-1:0] orbit_len_o,
    output logic [ReleaseLatBits-1:0] release_lat_o,
    output logic relock_o,
    output logic commit_valid_o,
    output logic [OrbitBits-1:0] commit_orbit_o,
    output logic [ErrBits-1:0] irq_enable_o,
    output logic [ErrBits-1:0] sticky_o,
    output logic [1:0][ThrBits-1:0] seed_thr_o,
    output logic [1:0][ThrBits-1:0] ntt_thr_o,
    output logic [1:0][ThrBits-1:0] eg_thr_o,
    output logic [1:0][ThrBits-1:0] jet_thr_o,
    output logic [1:0][ThrBits-1:0] sum_thr_o,
    output logic [1:0][HtThrBits-1:0] ht_thr_o,
    output dtau_coef_t [1:0][MaxCoreRows-1:0] sum_coef_o,
    output logic [1:0][MaxLinks-1:0] link_mask_o,
    output dtau_pair_rule_t [1:0] ditau_rule_o,
    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // CONTROL REGISTERS
  // ---------------------------------------------------------------------------

  logic [  OrbitLenBits-1:0] orbit_len_q;
  logic [ReleaseLatBits-1:0] release_lat_q;
  logic                      relock_q;
  logic                      commit_valid_q;
  logic [     OrbitBits-1:0] commit_orbit_q;
  logic [       ErrBits-1:0] irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orbit_len_q <= OrbitLenBits'(OrbitLenReset);
      release_lat_q <= ReleaseLatBits'(ReleaseLatReset);
      relock_q <= 1'b0;
      commit_valid_q <= 1'b0;
      commit_orbit_q <= '0;
      irq_enable_q <= '0;
    end else begin
      relock_q <= ctrl_write_i && write_data_i[0];
      commit_valid_q <= commit_write_i;
      if (orbit_len_write_i) orbit_len_q <= write_data_i[OrbitLenBits-1:0];
      if (release_lat_write_i) release_lat_q <= write_data_i[ReleaseLatBits-1:0];
      if (commit_write_i) commit_orbit_q <= write_data_i;
      if (irq_enable_write_i) irq_enable_q <= write_data_i[ErrBits-1:0];
    end
  end

  assign orbit_len_o = orbit_len_q;
  assign release_lat_o = release_lat_q;
  assign relock_o = relock_q;
  assign commit_valid_o = commit_valid_q;
  assign commit_orbit_o = commit_orbit_q;
  assign irq_enable_o = irq_enable_q;

  // ---------------------------------------------------------------------------
  // SHADOWED CONFIGURATION GROUP
  // ---------------------------------------------------------------------------

  logic [1:0][  ThrBits-1:0] seed_thr_q;
  logic [1:0][  ThrBits-1:0] ntt_thr_q;
  logic [1:0][  ThrBits-1:0] eg_thr_q;
  logic [1:0][  ThrBits-1:0] jet_thr_q;
  logic [1:0][ MaxLinks-1:0] link_mask_q;
  logic [1:0][  ThrBits-1:0] sum_thr_q;
  logic [1:0][HtThrBits-1:0] ht_thr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_thr_q <= '0;
      ntt_thr_q <= '0;
      eg_thr_q <= '0;
      jet_thr_q <= '0;
      link_mask_q <= '0;
      sum_thr_q <= '0;
      ht_thr_q <= '0;
    end else begin
      if (seed_thr_write_i) seed_thr_q[shadow_i] <= write_data_i[ThrBits-1:0];
      if (ntt_thr_write_i) ntt_thr_q[shadow_i] <= write_data_i[ThrBits-1:0];
      if (eg_thr_write_i) eg_thr_q[shadow_i] <= write_data_i[ThrBits-1:0];
      if (jet_thr_write_i) jet_thr_q[shadow_i] <= write_data_i[ThrBits-1:0];
      if (link_mask0_write_i) link_mask_q[shadow_i][31:0] <= write_data_i;
      if (link_mask1_write_i) begin
        link_mask_q[shadow_i][MaxLinks-1:32] <= write_data_i[MaxLinks-33:0];
      end
      if (sum_thr_write_i) sum_thr_q[shadow_i] <= write_data_i[ThrBits-1:0];
      if (ht_thr_write_i) ht_thr_q[shadow_i] <= write_data_i[HtThrBits-1:0];
    end
  end

  // Sum coefficients of the core rows, the other rows read 0
  localparam int unsigned CoreRows = core_rows(Cfg);

  dtau_coef_t [1:0][CoreRows-1:0] sum_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_coef_q <= '0;
    end else begin
      for (int row = 0; row < CoreRows; row++) begin
        if (sum_coef_write_i && 32'(sum_coef_row_i) == row) begin
          sum_coef_q[shadow_i][row] <= write_data_i;
        end
      end
    end
  end

  always_comb begin
    sum_coef_o = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < CoreRows; row++) begin
        sum_coef_o[bank][row] = sum_coef_q[bank][row];
      end
    end
  end

  // Di-tau pair rule, DR2 max at 1,023 after reset
  localparam int unsigned Dr2MaxLsb = 16;  // DITAU_DR2 [25:16]
  localparam dtau_pair_rule_t RuleReset = '{
      thr: '0,
      wp_lead: '0,
      wp_sub: '0,
      dr2_min: '0,
      dr2_max: '1
  };

  dtau_pair_rule_t [1:0] ditau_rule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ditau_rule_q <= {RuleReset, RuleReset};
    end else begin
      if (ditau_thr_write_i) ditau_rule_q[shadow_i].thr <= write_data_i[CalEtBits-1:0];
      if (ditau_wp_write_i) begin
        ditau_rule_q[shadow_i].wp_lead <= write_data_i[1:0];
        ditau_rule_q[shadow_i].wp_sub  <= write_data_i[3:2];
      end
      if (ditau_dr2_write_i) begin
        ditau_rule_q[shadow_i].dr2_min <= write_data_i[Dr2LimitBits-1:0];
        ditau_rule_q[shadow_i].dr2_max <= write_data_i[Dr2MaxLsb+:Dr2LimitBits];
      end
    end
  end

  assign seed_thr_o = seed_thr_q;
  assign ntt_thr_o = ntt_thr_q;
  assign eg_thr_o = eg_thr_q;
  assign jet_thr_o = jet_thr_q;
  assign link_mask_o = link_mask_q;
  assign sum_thr_o = sum_thr_q;
  assign ht_thr_o = ht_thr_q;
  assign ditau_rule_o = ditau_rule_q;

  // ---------------------------------------------------------------------------
  // STICKY ERRORS AND INTERRUPT
  // ---------------------------------------------------------------------------

  logic [ErrBits-1:0] sticky_q;
  logic [ErrBits-1:0] sticky_set;
  logic [ErrBits-1:0] sticky_clear;
  logic               irq_q;

  always_comb begin
    sticky_set = '0;
    sticky_set[ErrBc0] = timing_status_i.ev_bc0_error;
    for (int link = 0; link < Cfg.NumLinks; link++) begin
      if (!lane_status_i[link].masked) begin
        sticky_set[ErrCrc] |= lane_status_i[link].ev_crc;
        sticky_set[ErrFraming] |= lane_status_i[link].ev_framing;
        sticky_set[ErrLinkId] |= lane_status_i[link].ev_id;
        sticky_set[ErrBx] |= lane_status_i[link].ev_bx;
        sticky_set[ErrWindow] |= lane_status_i[link].ev_window;
        sticky_set[ErrLinkDown] |= lane_status_i[link].ev_down;
      end
    end
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      if (!exch_status_i[lane].masked) begin
        sticky_set[ErrExchCrc] |= exch_status_i[lane].ev_crc;
        sticky_set[ErrExchFraming] |= exch_status_i[lane].ev_framing;
        sticky_set[ErrExchId] |= exch_status_i[lane].ev_id;
        sticky_set[ErrExchBx] |= exch_status_i[lane].ev_bx;
        sticky_set[ErrExchWindow] |= exch_status_i[lane].ev_window;
        sticky_set[ErrExchDown] |= exch_status_i[lane].ev_down;
        sticky_set[ErrExchUnusable] |= exch_status_i[lane].ev_playback ||
            exch_status_i[lane].ev_bank;
      end
    end
    sticky_set[ErrLutDed] = lut_status_i.ev_ded;
    sticky_set[ErrOverflow] = drop_i.valid && (drop_i.presort != '0 || drop_i.sort != '0) ||
        eg_drop_i.valid && eg_drop_i.sort != '0 || jet_drop_i.valid && jet_drop_i.sort != '0;
    sticky_set[ErrReadoutLost] = readout_status_i.ev_lost;
    sticky_set[ErrReadoutStrobe] = readout_status_i.ev_strobe;
    sticky_set[ErrReadoutDed] = readout_status_i.ev_ded;
  end

  assign sticky_clear = sticky_write_i ? write_data_i[ErrBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q <= '0;
      irq_q <= 1'b0;
    end else begin
      sticky_q <= (sticky_q & ~sticky_clear) | sticky_set;
      irq_q <= |(sticky_q & irq_enable_q);
    end
  end

  assign sticky_o = sticky_q;
  assign irq_o = irq_q;

  localparam int unsigned RuleBits = $bits(dtau_pair_rule_t);
  localparam int unsigned ConfigBits =
      5 * ThrBits + HtThrBits + MaxLinks + 2 * CoefBits * CoreRows + RuleBits;

  logic [ConfigBits-1:0] active_config;  // checked only

  assign active_config = {
    seed_thr_q[!shadow_i],
    ntt_thr_q[!shadow_i],
    eg_thr_q[!shadow_i],
    jet_thr_q[!shadow_i],
    sum_thr_q[!shadow_i],
    ht_thr_q[!shadow_i],
    sum_coef_q[!shadow_i],
    link_mask_q[!shadow_i],
    ditau_rule_q[!shadow_i]
  };

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  one_write_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        ctrl_write_i,
        orbit_len_write_i,
        release_lat_write_i,
        commit_write_i,
        irq_enable_write_i,
        sticky_write_i,
        seed_thr_write_i,
        ntt_thr_write_i,
        eg_thr_write_i,
        jet_thr_write_i,
        sum_thr_write_i,
        ht_thr_write_i,
        sum_coef_write_i,
        link_mask0_write_i,
        link_mask1_write_i,
        ditau_thr_write_i,
        ditau_wp_write_i,
        ditau_dr2_write_i
      }
  ));

  active_bank_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
      shadow_i
  ) |-> $stable(
      active_config
  ));

  // verilator lint_on SYNCASYNCNET

endmodule
