// Cover points of the jet finder: slots, plateau ties and halo towers.
module dtau_cover_jet_finder #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Slots = dtau_pkg::jet_slots(Cfg),
    localparam int unsigned Half = Cfg.JetHalf,
    localparam int unsigned CoreCols = dtau_pkg::core_cols(Cfg),
    localparam int unsigned WinCols = CoreCols + 2 * Half,
    localparam int unsigned Width = 2 * Half + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stream_i,  // window stage
    input logic [2:0] step_i,
    input logic [Width-1:0][WinCols-1:0][Cfg.EtBits-1:0] win_raw_i,
    input logic [dtau_pkg::ThrBits-1:0] thr_i,
    input logic seed_stage_i,  // column stage, seeds formed
    input logic [CoreCols-1:0] seed_i,
    input logic row_valid_i,
    input dtau_pkg::dtau_jet_t [Slots-1:0] jets_i
);

  localparam int unsigned MaxSlots = 6;
  localparam int unsigned CoreRows = dtau_pkg::core_rows(Cfg);
  localparam int unsigned FirstRow = Cfg.HaloRows - Half;
  localparam int unsigned Centre = Half * Width + Half;  // row-major place in the window

  // SLOTS HOLDING A SEED
  logic [MaxSlots-1:0] slot_seed;

  always_comb begin
    slot_seed = '0;
    for (int unsigned g = 0; g < Slots && g < MaxSlots; g++) begin
      slot_seed[g] = row_valid_i && jets_i[g].valid;
    end
  end

  // WINDOW OF EVERY CORE COLUMN
  // The seed rule is written out again here, tower against tower, so that a
  // point says what the window held and not what the finder decided.
  logic [CoreCols-1:0] tie;
  logic [CoreCols-1:0] halo_beaten;

  always_comb begin
    for (int unsigned j = 0; j < CoreCols; j++) begin
      logic [Cfg.EtBits-1:0] centre;
      logic core_beats;
      logic halo_beats;

      centre     = win_raw_i[Half][j+Half];
      tie[j]     = 1'b0;
      core_beats = 1'b0;
      halo_beats = 1'b0;

      for (int unsigned r = 0; r < Width; r++) begin
        for (int unsigned c = 0; c < Width; c++) begin
          int unsigned row;
          logic in_halo;
          logic beats;

          row = FirstRow + 32'(step_i) + r;
          in_halo = row < Cfg.HaloRows || row >= Cfg.HaloRows + CoreRows || j + c < Half
              || j + c >= Half + CoreCols;
          beats   = win_raw_i[r][j+c] > centre
              || (win_raw_i[r][j+c] == centre && r * Width + c < Centre);

          if (r * Width + c != Centre) begin
            tie[j] |= win_raw_i[r][j+c] == centre;
            if (in_halo) halo_beats |= beats;
            else core_beats |= beats;
          end
        end
      end

      halo_beaten[j] = dtau_pkg::ThrBits'(centre) > thr_i && !core_beats && halo_beats;
    end
  end

  // The seeds of a window stage are formed one cycle later.
  logic [CoreCols-1:0] tie_q;
  logic [CoreCols-1:0] halo_beaten_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_q         <= '0;
      halo_beaten_q <= '0;
    end else begin
      tie_q         <= stream_i ? tie : '0;
      halo_beaten_q <= stream_i ? halo_beaten : '0;
    end
  end

  c_jet_slot_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_seed[0]);

  c_jet_slot_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_seed[1]);

  c_jet_slot_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_seed[2]);

  c_jet_slot_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_seed[3]);

  c_jet_slot_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_seed[4]);

  c_jet_slot_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_seed[5]);

  // A seed with an equal tower in its window, which must then lie later
  c_jet_plateau_tie :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_stage_i && |(seed_i & tie_q));

  // A tower above threshold that beats every core tower of its window but
  // loses to a halo tower
  c_jet_halo_beats_seed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      seed_stage_i && |(~seed_i & halo_beaten_q));

endmodule
