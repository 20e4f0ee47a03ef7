module dtau_bank_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Links = Cfg.NumLinks,
    localparam int unsigned Keep = Cfg.RowKeep,
    localparam int unsigned ThrBits = dtau_pkg::ThrBits,
    localparam int unsigned MaxLinks = dtau_pkg::MaxLinks
) (
    input logic clk_i,
    input logic rst_n,
    input dtau_pkg::dtau_rel_t rel,
    input logic [1:0][ThrBits-1:0] seed_thr,
    input logic [1:0][ThrBits-1:0] ntt_thr,
    input logic [1:0][ThrBits-1:0] eg_thr,
    input logic [1:0][ThrBits-1:0] jet_thr,
    input logic [1:0][ThrBits-1:0] sum_thr,
    input logic [1:0][dtau_pkg::HtThrBits-1:0] ht_thr,
    input dtau_pkg::dtau_coef_t [1:0][dtau_pkg::MaxCoreRows-1:0] sum_coef,
    input logic [1:0][MaxLinks-1:0] link_mask,
    input logic [Links-1:0] lane_mask,  // mask bit each lane holds
    input logic grid_write,  // tower words entering the grid
    input logic [ThrBits-1:0] grid_threshold,  // nTT threshold in use
    input logic seed_step,  // row pipeline streaming
    input logic [ThrBits-1:0] seed_threshold,  // seed threshold in use
    input logic [ThrBits-1:0] eg_threshold,  // e/gamma threshold in use
    input logic jet_step,  // jet seeds formed
    input logic [ThrBits-1:0] jet_threshold,  // jet threshold in use
    input logic sum_step,  // tower rows gated
    input logic [ThrBits-1:0] sum_threshold,  // sum threshold in use
    input logic coef_step,  // tower row coefficients read
    input logic coef_bank,
    input logic jet_coef_step,  // jet coefficients read
    input logic jet_coef_bank,
    input logic ht_step,  // HT_THR read
    input logic ht_bank,
    input logic [Keep-1:0] cal_valid,
    input logic [Keep-1:0] cal_bank,
    input logic [1:0] iso_valid,
    input logic [1:0] iso_bank,
    input logic [1:0] eg_valid,  // shape and H/E lookups share their slots
    input logic [1:0] eg_bank,
    input logic pu_valid,
    input logic pu_bank,
    input logic [1:0] jet_valid,
    input logic [1:0] jet_bank,
    input logic cal_win_write,  // window write issued to a RAM
    input logic cal_win_bank,
    input logic iso_win_write,
    input logic iso_win_bank,
    input logic pu_win_write,
    input logic pu_win_bank,
    input logic shape_win_write,
    input logic shape_win_bank,
    input logic hoe_win_write,
    input logic hoe_win_bank,
    input logic jet_win_write,
    input logic jet_win_bank,
    input dtau_pkg::dtau_pair_rule_t [1:0] ditau_rule,
    input logic ditau_step,  // pair tests of one lane word
    input dtau_pkg::dtau_pair_rule_t ditau_rule_used
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned Pairs = Cfg.NumOut / 2;

  // READ SLOTS, IN CYCLES AFTER THE RELEASE
  localparam int unsigned MaskFirst = 1;
  localparam int unsigned MaskLast = CyclesPerBx - 1;
  localparam int unsigned NttFirst = 2;
  localparam int unsigned NttLast = NttFirst + PayloadWords - 1;
  localparam int unsigned PileupAt = 14;  // lookup of R + 13, registered in the LUT
  localparam int unsigned SeedFirst = 22;
  localparam int unsigned SeedLast = SeedFirst + CoreRows - 1;
  localparam int unsigned CalFirst = RowOut + 1;
  localparam int unsigned CalLast = CalFirst + CoreRows - 1;
  localparam int unsigned IsoFirst = 43;
  localparam int unsigned IsoLast = IsoFirst + Pairs - 1;
  localparam int unsigned JetFirst = GridPresent + 3;
  localparam int unsigned JetLast = JetFirst + CoreRows - 1;
  localparam int unsigned SumFirst = GridPresent + 1;
  localparam int unsigned SumLast = SumFirst + CoreRows - 1;
  localparam int unsigned CoefFirst = GridPresent + 3;
  localparam int unsigned CoefLast = CoefFirst + CoreRows - 1;
  localparam int unsigned JetCoefFirst = JetWordOut;
  localparam int unsigned JetCoefLast = JetCoefFirst + Pairs - 1;
  localparam int unsigned HtFirst = JetWordOut + 1;
  localparam int unsigned HtLast = HtFirst + Pairs - 1;
  localparam int unsigned DitauFirst = 52;  // lane word 0 at the pair finder
  localparam int unsigned LastRead = DitauFirst + Pairs - 1;

  // RELEASE HISTORY
  // Entry d holds the release of d cycles ago, entry 0 the current cycle.
  logic [LastRead:0] started;
  logic [LastRead:0] bank;
  logic [LastRead:0] ready;
  logic [LastRead:1] started_q;
  logic [LastRead:1] bank_q;
  logic [LastRead:1] ready_q;

  assign started = {started_q, rel.active && rel.start};
  assign bank    = {bank_q, rel.tag.bank};
  assign ready   = {ready_q, rel.tag.lut_ready};

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      bank_q    <= '0;
      ready_q   <= '0;
    end else begin
      started_q <= started[LastRead-1:0];
      bank_q    <= bank[LastRead-1:0];
      ready_q   <= ready[LastRead-1:0];
    end
  end

  function automatic logic released_in(int unsigned first, int unsigned last);
    logic found;
    found = 1'b0;
    for (int unsigned d = first; d <= last; d++) found |= started[d];
    return found;
  endfunction

  function automatic logic one_release_in(int unsigned first, int unsigned last);
    int unsigned count;
    count = 0;
    for (int unsigned d = first; d <= last; d++) count += 32'(started[d]);
    return count == 1;
  endfunction

  function automatic logic bank_in(int unsigned first, int unsigned last);
    logic result;
    result = 1'b0;
    for (int unsigned d = first; d <= last; d++) result |= started[d] && bank[d];
    return result;
  endfunction

  // BANKS IN USE
  // A bank is in use from the release of one of its crossings to that
  // crossing's last read. LUT contents only matter to crossings released
  // after the init pass.
  logic [1:0] reg_busy;
  logic [1:0] lut_busy;

  always_comb begin
    reg_busy = '0;
    lut_busy = '0;
    for (int unsigned d = 0; d <= LastRead; d++) begin
      if (started[d]) begin
        if (d > 0) reg_busy[bank[d]] = 1'b1;
        if (ready[d]) lut_busy[bank[d]] = 1'b1;
      end
    end
  end

  // REGISTER VALUES OF THE LAST CYCLE
  logic [1:0][ThrBits-1:0] seed_thr_q;
  logic [1:0][ThrBits-1:0] ntt_thr_q;
  logic [1:0][ThrBits-1:0] eg_thr_q;
  logic [1:0][MaxLinks-1:0] link_mask_q;
  logic [1:0][ThrBits-1:0] jet_thr_q;
  logic [1:0][ThrBits-1:0] sum_thr_q;
  logic [1:0][HtThrBits-1:0] ht_thr_q;
  dtau_coef_t [1:0][MaxCoreRows-1:0] sum_coef_q;
  dtau_pair_rule_t [1:0] ditau_rule_q;

  always_ff @(posedge clk_i) begin
    seed_thr_q  <= seed_thr;
    ntt_thr_q   <= ntt_thr;
    eg_thr_q    <= eg_thr;
    link_mask_q <= link_mask;
    jet_thr_q   <= jet_thr;
    sum_thr_q   <= sum_thr;
    ht_thr_q    <= ht_thr;
    sum_coef_q  <= sum_coef;
    ditau_rule_q <= ditau_rule;
  end

  // PROPERTIES
  logic mask_bank;
  logic ntt_bank;
  logic seed_bank;
  logic pu_slot_bank;
  logic cal_slot_bank;
  logic iso_slot_bank;
  logic jet_seed_bank;
  logic sum_slot_bank;
  logic coef_slot_bank;
  logic jet_coef_slot_bank;
  logic ht_slot_bank;
  logic ditau_slot_bank;

  assign mask_bank          = bank_in(MaskFirst, MaskLast);
  assign ntt_bank           = bank_in(NttFirst, NttLast);
  assign seed_bank          = bank_in(SeedFirst, SeedLast);
  assign pu_slot_bank       = bank_in(PileupAt, PileupAt);
  assign cal_slot_bank      = bank_in(CalFirst, CalLast);
  assign iso_slot_bank      = bank_in(IsoFirst, IsoLast);
  assign jet_seed_bank      = bank_in(JetFirst, JetLast);
  assign sum_slot_bank      = bank_in(SumFirst, SumLast);
  assign coef_slot_bank     = bank_in(CoefFirst, CoefLast);
  assign jet_coef_slot_bank = bank_in(JetCoefFirst, JetCoefLast);
  assign ht_slot_bank       = bank_in(HtFirst, HtLast);
  assign ditau_slot_bank    = bank_in(DitauFirst, LastRead);

  for (genvar link = 0; link < Links; link++) begin : g_lane
    always_comb begin
      if (rst_n && released_in(MaskFirst, MaskLast)) begin
        mask_of_tag_bank : assert (lane_mask[link] == link_mask[mask_bank][link]);
      end
    end
  end

  always_comb begin
    if (rst_n && grid_write) begin
      ntt_slot_of_one_crossing : assert (one_release_in(NttFirst, NttLast));
      ntt_threshold_of_tag_bank : assert (grid_threshold == ntt_thr[ntt_bank]);
    end
  end

  always_comb begin
    if (rst_n && seed_step) begin
      seed_slot_of_one_crossing : assert (one_release_in(SeedFirst, SeedLast));
      seed_threshold_of_tag_bank : assert (seed_threshold == seed_thr[seed_bank]);
      eg_threshold_of_tag_bank : assert (eg_threshold == eg_thr[seed_bank]);
    end
  end

  always_comb begin
    if (rst_n && pu_valid) begin
      pu_slot_of_one_crossing : assert (one_release_in(PileupAt, PileupAt));
      pu_lookup_of_tag_bank : assert (pu_bank == pu_slot_bank);
    end
  end

  for (genvar port = 0; port < Keep; port++) begin : g_cal
    always_comb begin
      if (rst_n && cal_valid[port]) begin
        cal_slot_of_one_crossing : assert (one_release_in(CalFirst, CalLast));
        cal_lookup_of_tag_bank : assert (cal_bank[port] == cal_slot_bank);
      end
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_iso
    always_comb begin
      if (rst_n && iso_valid[port]) begin
        iso_slot_of_one_crossing : assert (one_release_in(IsoFirst, IsoLast));
        iso_lookup_of_tag_bank : assert (iso_bank[port] == iso_slot_bank);
      end
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_eg
    always_comb begin
      if (rst_n && eg_valid[port]) begin
        eg_slot_of_one_crossing : assert (one_release_in(IsoFirst, IsoLast));
        eg_lookup_of_tag_bank : assert (eg_bank[port] == iso_slot_bank);
      end
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_jet
    always_comb begin
      if (rst_n && jet_valid[port]) begin
        jet_lookup_slot_of_one_crossing : assert (one_release_in(IsoFirst, IsoLast));
        jet_lookup_of_tag_bank : assert (jet_bank[port] == iso_slot_bank);
      end
    end
  end

  // ENERGY SUMS AND JET THRESHOLD
  always_comb begin
    if (rst_n && jet_step) begin
      jet_seed_slot_of_one_crossing : assert (one_release_in(JetFirst, JetLast));
      jet_threshold_of_tag_bank : assert (jet_threshold == jet_thr[jet_seed_bank]);
    end
    if (rst_n && sum_step) begin
      sum_slot_of_one_crossing : assert (one_release_in(SumFirst, SumLast));
      sum_threshold_of_tag_bank : assert (sum_threshold == sum_thr[sum_slot_bank]);
    end
    if (rst_n && coef_step) begin
      coef_slot_of_one_crossing : assert (one_release_in(CoefFirst, CoefLast));
      coef_of_tag_bank : assert (coef_bank == coef_slot_bank);
    end
    if (rst_n && jet_coef_step) begin
      jet_coef_slot_of_one_crossing : assert (one_release_in(JetCoefFirst, JetCoefLast));
      jet_coef_of_tag_bank : assert (jet_coef_bank == jet_coef_slot_bank);
    end
    if (rst_n && ht_step) begin
      ht_slot_of_one_crossing : assert (one_release_in(HtFirst, HtLast));
      ht_threshold_of_tag_bank : assert (ht_bank == ht_slot_bank);
    end
  end

  // PAIR RULE
  always_comb begin
    if (rst_n && ditau_step) begin
      ditau_slot_of_one_crossing : assert (one_release_in(DitauFirst, LastRead));
      ditau_rule_of_tag_bank : assert (ditau_rule_used == ditau_rule[ditau_slot_bank]);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      if (rst_n && reg_busy[b]) begin
        seed_thr_held : assert (seed_thr[b] == seed_thr_q[b]);
        ntt_thr_held : assert (ntt_thr[b] == ntt_thr_q[b]);
        eg_thr_held : assert (eg_thr[b] == eg_thr_q[b]);
        link_mask_held : assert (link_mask[b] == link_mask_q[b]);
        jet_thr_held : assert (jet_thr[b] == jet_thr_q[b]);
        sum_thr_held : assert (sum_thr[b] == sum_thr_q[b]);
        ht_thr_held : assert (ht_thr[b] == ht_thr_q[b]);
        sum_coef_held : assert (sum_coef[b][CoreRows-1:0] == sum_coef_q[b][CoreRows-1:0]);
        ditau_rule_held : assert (ditau_rule[b] == ditau_rule_q[b]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cal_no_window_write_in_use : assert (!(cal_win_write && lut_busy[cal_win_bank]));
      iso_no_window_write_in_use : assert (!(iso_win_write && lut_busy[iso_win_bank]));
      pu_no_window_write_in_use : assert (!(pu_win_write && lut_busy[pu_win_bank]));
      shape_no_window_write_in_use : assert (!(shape_win_write && lut_busy[shape_win_bank]));
      hoe_no_window_write_in_use : assert (!(hoe_win_write && lut_busy[hoe_win_bank]));
      jet_no_window_write_in_use : assert (!(jet_win_write && lut_busy[jet_win_bank]));
    end
  end

endmodule
