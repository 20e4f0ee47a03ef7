module dtau_bank_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Links = Cfg.NumLinks,
    localparam int unsigned Keep = Cfg.RowKeep,
    localparam int unsigned ThrBits = dtau_pkg::ThrBits,
    localparam int unsigned MaxLinks = dtau_pkg::MaxLinks
) (
    input logic                                            clk_i,
    input logic                                            rst_n,
    input dtau_pkg::dtau_rel_t                             rel,
    input logic                [        1:0][ ThrBits-1:0] seed_thr,
    input logic                [        1:0][ ThrBits-1:0] ntt_thr,
    input logic                [        1:0][MaxLinks-1:0] link_mask,
    input logic                                            grid_write,
    input logic                [ThrBits-1:0]               grid_threshold,
    input logic                                            seed_step,
    input logic                [ThrBits-1:0]               seed_threshold,
    input logic                [   Keep-1:0]               cal_valid,
    input logic                [   Keep-1:0]               cal_bank,
    input logic                [        1:0]               iso_valid,
    input logic                [        1:0]               iso_bank,
    input logic                                            cal_win_write,
    input logic                                            cal_win_bank,
    input logic                                            iso_win_write,
    input logic                                            iso_win_bank
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned Pairs = Cfg.NumOut / 2;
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
  localparam int unsigned CoefTap = 2;  // tower sums tap of the coefficient read
  localparam int unsigned CoefFirst = GridPresent + CoefTap + 1;
  localparam int unsigned CoefLast = CoefFirst + CoreRows - 1;
  localparam int unsigned HtFirst = JetWordOut + 1;
  localparam int unsigned HtLast = HtFirst + Pairs - 1;
  localparam int unsigned DitauFirst = 52;  // lane word 0 at the pair finder
  localparam int unsigned LastRead = DitauFirst + Pairs - 1;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_n);

  // MASK BIT HELD BY EACH LANE
  logic [Links-1:0] lane_mask;

  for (genvar link = 0; link < Links; link++) begin : g_lane
    assign lane_mask[link] = gen_lane[link].u_lane.u_fsm.mask_q;
  end

  // PILE-UP LOOKUP AND WINDOW WRITE
  logic pu_valid;
  logic pu_bank;
  logic pu_win_write;
  logic pu_win_bank;

  if (Cfg.HasPileup) begin : g_pileup
    assign pu_valid     = u_pileup.gen_lut.u_lut.read_valid_q;
    assign pu_bank      = u_pileup.gen_lut.u_lut.read_bank_q;
    assign pu_win_write = u_pileup.gen_lut.u_lut.win_write;
    assign pu_win_bank  = u_pileup.gen_lut.u_lut.win_bank;
  end else begin : g_no_pileup
    assign pu_valid     = 1'b0;
    assign pu_bank      = 1'b0;
    assign pu_win_write = 1'b0;
    assign pu_win_bank  = 1'b0;
  end

  // E/GAMMA LOOKUPS, WINDOW WRITES AND THRESHOLD
  logic [        1:0]              eg_valid;
  logic [        1:0]              eg_bank;
  logic                            shape_win_write;
  logic                            shape_win_bank;
  logic                            hoe_win_write;
  logic                            hoe_win_bank;
  logic [        1:0][ThrBits-1:0] eg_thr;
  logic [ThrBits-1:0]              eg_threshold;

  assign eg_valid = u_cand_path.eg_lookup_valid;
  assign eg_bank = u_cand_path.eg_lookup_bank;
  assign shape_win_write = u_cand_path.u_eg_shape_lut.win_issue &&
      u_cand_path.u_eg_shape_lut.win_req_i.write;
  assign shape_win_bank = u_cand_path.u_eg_shape_lut.win_bank;
  assign hoe_win_write = u_cand_path.u_eg_hoe_lut.win_issue &&
      u_cand_path.u_eg_hoe_lut.win_req_i.write;
  assign hoe_win_bank = u_cand_path.u_eg_hoe_lut.win_bank;
  assign eg_thr = u_csr.eg_thr_o;
  assign eg_threshold = u_row_pipe.eg_thr_run_q;

  // JET AND ENERGY SUMS READS, WINDOW WRITES AND REGISTERS
  logic       [        1:0][    ThrBits-1:0] jet_thr;
  logic       [        1:0][    ThrBits-1:0] sum_thr;
  logic       [        1:0][  HtThrBits-1:0] ht_thr;
  dtau_coef_t [        1:0][MaxCoreRows-1:0] sum_coef;
  logic                                      jet_step;
  logic       [ThrBits-1:0]                  jet_threshold;
  logic                                      sum_step;
  logic       [ThrBits-1:0]                  sum_threshold;
  logic                                      coef_step;
  logic                                      coef_bank;
  logic                                      jet_coef_step;
  logic                                      jet_coef_bank;
  logic                                      ht_step;
  logic                                      ht_bank;
  logic       [        1:0]                  jet_valid;
  logic       [        1:0]                  jet_bank;
  logic                                      jet_win_write;
  logic                                      jet_win_bank;

  assign jet_thr = u_csr.jet_thr_o;
  assign sum_thr = u_csr.sum_thr_o;
  assign ht_thr = u_csr.ht_thr_o;
  assign sum_coef = u_csr.sum_coef_o;
  assign jet_step = u_jet_finder.col_stage_q;
  assign jet_threshold = u_jet_finder.thr_q;
  assign sum_step = |u_energy_sums.u_tower_sums.tap_q[CoreRows-1:0];
  assign sum_threshold = u_energy_sums.u_tower_sums.thr_q;
  assign coef_step = |u_energy_sums.u_tower_sums.tap_q[CoefTap+CoreRows-1:CoefTap];
  assign coef_bank = u_energy_sums.u_tower_sums.part_bank_q;
  assign jet_coef_step = u_energy_sums.u_jet_sums.jet_valid_i;
  assign jet_coef_bank = u_energy_sums.u_jet_sums.bank_i;
  assign ht_step = u_energy_sums.u_jet_sums.valid_q[0];
  assign ht_bank = u_energy_sums.u_jet_sums.bank_q;
  assign jet_valid = u_jet_path.lookup_valid;
  assign jet_bank = u_jet_path.lookup_bank;
  assign jet_win_write = u_jet_path.u_jet_lut.win_issue && u_jet_path.u_jet_lut.win_req_i.write;
  assign jet_win_bank = u_jet_path.u_jet_lut.win_bank;

  // PAIR RULE READS AND REGISTERS
  dtau_pair_rule_t [1:0] ditau_rule;
  logic                  ditau_step;
  dtau_pair_rule_t       ditau_rule_used;

  assign ditau_rule = u_csr.ditau_rule_o;
  assign ditau_step = |u_exchange.u_ditau.test_sel;
  assign ditau_rule_used = u_exchange.u_ditau.rule;

  // RELEASES OF THE LAST CYCLES
  logic              release_start;
  logic [LastRead:1] started_q;

  assign release_start = rel.active && rel.start;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      started_q <= {started_q[LastRead-1:1], release_start};
    end
  end

  function automatic logic one_release(logic [LastRead:1] started, int unsigned first,
                                       int unsigned last);
    int unsigned count;
    count = 0;
    for (int unsigned d = first; d <= last; d++) count += 32'(started[d]);
    return count == 1;
  endfunction

  // READS BY THE TAG BANK
  property reads_in_slot(logic [LastRead:1] started, logic read, int unsigned first,
                         int unsigned last);
    read |-> one_release(
        started, first, last
    );
  endproperty

  property mask_held;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |=> (lane_mask == link_mask[b][Links-1:0]) [* MaskLast];
  endproperty

  property ntt_threshold_held;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##NttFirst(grid_write && grid_threshold == ntt_thr[b]) [* PayloadWords];
  endproperty

  property seed_threshold_held;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##SeedFirst(seed_step && seed_threshold == seed_thr[b]) [* CoreRows];
  endproperty

  property eg_threshold_held;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##SeedFirst(seed_step && eg_threshold == eg_thr[b]) [* CoreRows];
  endproperty

  property cal_lookups_in_bank;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##CalFirst(&cal_valid && cal_bank == {Keep{b}}) [* CoreRows];
  endproperty

  property iso_lookups_in_bank;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##IsoFirst(&iso_valid && iso_bank == {2{b}}) [* Pairs];
  endproperty

  property eg_lookups_in_bank;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##IsoFirst(&eg_valid && eg_bank == {2{b}}) [* Pairs];
  endproperty

  property jet_lookups_in_bank;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##IsoFirst(&jet_valid && jet_bank == {2{b}}) [* Pairs];
  endproperty

  property jet_threshold_held;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##JetFirst(jet_step && jet_threshold == jet_thr[b]) [* CoreRows];
  endproperty

  property sum_threshold_held;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##SumFirst(sum_step && sum_threshold == sum_thr[b]) [* CoreRows];
  endproperty

  property coef_in_bank;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##CoefFirst(coef_step && coef_bank == b) [* CoreRows];
  endproperty

  property jet_coef_in_bank;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##JetWordOut(jet_coef_step && jet_coef_bank == b) [* Pairs];
  endproperty

  property ht_threshold_in_bank;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##HtFirst(ht_step && ht_bank == b) [* Pairs];
  endproperty

  property ditau_rule_in_bank;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |-> ##DitauFirst(ditau_step && ditau_rule_used == ditau_rule[b]) [* Pairs];
  endproperty

  property pu_lookup_in_bank;
    logic b;
    (release_start && rel.tag.lut_ready,
    b = rel.tag.bank
    ) |-> ##PileupAt(pu_valid && pu_bank == b);
  endproperty

  mask_of_tag_bank :
  assert property (mask_held);

  if (Cfg.HasPileup) begin : g_pileup_props
    pu_lookup_of_tag_bank :
    assert property (pu_lookup_in_bank);

    pu_slot_of_one_crossing :
    assert property (reads_in_slot(started_q, pu_valid, PileupAt, PileupAt));
  end

  ntt_threshold_of_tag_bank :
  assert property (ntt_threshold_held);

  ntt_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, grid_write, NttFirst, NttLast));

  seed_threshold_of_tag_bank :
  assert property (seed_threshold_held);

  eg_threshold_of_tag_bank :
  assert property (eg_threshold_held);

  seed_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, seed_step, SeedFirst, SeedLast));

  cal_lookup_of_tag_bank :
  assert property (cal_lookups_in_bank);

  cal_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, |cal_valid, CalFirst, CalLast));

  iso_lookup_of_tag_bank :
  assert property (iso_lookups_in_bank);

  iso_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, |iso_valid, IsoFirst, IsoLast));

  eg_lookup_of_tag_bank :
  assert property (eg_lookups_in_bank);

  eg_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, |eg_valid, IsoFirst, IsoLast));

  jet_lookup_of_tag_bank :
  assert property (jet_lookups_in_bank);

  jet_lookup_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, |jet_valid, IsoFirst, IsoLast));

  jet_threshold_of_tag_bank :
  assert property (jet_threshold_held);

  jet_seed_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, jet_step, JetFirst, JetLast));

  sum_threshold_of_tag_bank :
  assert property (sum_threshold_held);

  sum_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, sum_step, SumFirst, SumLast));

  coef_of_tag_bank :
  assert property (coef_in_bank);

  coef_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, coef_step, CoefFirst, CoefLast));

  jet_coef_of_tag_bank :
  assert property (jet_coef_in_bank);

  jet_coef_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, jet_coef_step, JetWordOut, JetWordOut + Pairs - 1));

  ht_threshold_of_tag_bank :
  assert property (ht_threshold_in_bank);

  ht_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, ht_step, HtFirst, HtLast));

  ditau_rule_of_tag_bank :
  assert property (ditau_rule_in_bank);

  ditau_slot_of_one_crossing :
  assert property (reads_in_slot(started_q, ditau_step, DitauFirst, LastRead));

  // NO WRITE BEFORE THE LAST READ
  logic       [1:0][    ThrBits-1:0] seed_thr_q;
  logic       [1:0][    ThrBits-1:0] ntt_thr_q;
  logic       [1:0][    ThrBits-1:0] eg_thr_q;
  logic       [1:0][   MaxLinks-1:0] link_mask_q;
  logic       [1:0][    ThrBits-1:0] jet_thr_q;
  logic       [1:0][    ThrBits-1:0] sum_thr_q;
  logic       [1:0][  HtThrBits-1:0] ht_thr_q;
  dtau_coef_t [1:0][MaxCoreRows-1:0] sum_coef_q;
  dtau_pair_rule_t [1:0]             ditau_rule_q;
  logic       [1:0]                  held;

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

  for (genvar b = 0; b < 2; b++) begin : g_held
    assign held[b] = seed_thr[b] == seed_thr_q[b] && ntt_thr[b] == ntt_thr_q[b]
        && eg_thr[b] == eg_thr_q[b] && link_mask[b] == link_mask_q[b]
        && jet_thr[b] == jet_thr_q[b] && sum_thr[b] == sum_thr_q[b] && ht_thr[b] == ht_thr_q[b]
        && sum_coef[b][CoreRows-1:0] == sum_coef_q[b][CoreRows-1:0]
        && ditau_rule[b] == ditau_rule_q[b];
  end

  property registers_stable;
    logic b;
    (release_start,
    b = rel.tag.bank
    ) |=> held[b] [* LastRead];
  endproperty

  property no_window_write;
    logic b;
    (release_start && rel.tag.lut_ready,
    b = rel.tag.bank
    ) |-> !(cal_win_write && cal_win_bank == b || iso_win_write && iso_win_bank == b ||
            shape_win_write && shape_win_bank == b || hoe_win_write && hoe_win_bank == b ||
            jet_win_write && jet_win_bank == b) [* LastRead + 1];
  endproperty

  registers_held :
  assert property (registers_stable);

  no_window_write_in_use :
  assert property (no_window_write);

endmodule
