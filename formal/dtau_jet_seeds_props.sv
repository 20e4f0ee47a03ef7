module dtau_jet_seeds_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols,
    localparam int unsigned Slots = dtau_pkg::jet_slots(Cfg)
) (
    input logic                                                                    clk_i,
    input logic                                                                    rst_ni,
    input logic                                                                    xing_valid_i,
    input dtau_pkg::dtau_xing_t                                                    xing_i,
    input logic                 [      1:0][dtau_pkg::ThrBits-1:0]                 jet_thr_i,
    input logic                 [ Rows-1:0][             Cols-1:0][Cfg.EtBits-1:0] raw_et_i,
    input logic                                                                    row_valid_o,
    input logic                 [      2:0]                                        row_index_o,
    input dtau_pkg::dtau_jet_t  [Slots-1:0]                                        jets_o
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned CoreCols = core_cols(Cfg);
  localparam int unsigned GroupCols = jet_group_cols(Cfg);
  localparam int Half = Cfg.JetHalf;
  localparam int unsigned StrobeToRow = JetRowOut - GridPresent;
  localparam int unsigned Delay = StrobeToRow + CoreRows - 1;

  // SEEDS OF THE GRID AT THE STROBE
  logic [CoreRows-1:0][CoreCols-1:0] seed_ref;

  dtau_jet_ref #(
      .Cfg(Cfg)
  ) u_ref (
      .raw_et_i   (raw_et_i),
      .threshold_i(jet_thr_i[xing_i.tag.bank]),
      .seed_o     (seed_ref),
      .count_o    ()
  );

  logic [Delay:1] strobe_q;
  logic [Delay:1][CoreRows-1:0][CoreCols-1:0] seed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
    end else begin
      strobe_q <= {strobe_q[Delay-1:1], xing_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    seed_q <= {seed_q[Delay-1:1], seed_ref};
  end

  // SEEDS SENT SO FAR IN THE CROSSING
  logic [CoreCols-1:0] row_seeds;
  logic [CoreRows-1:0][CoreCols-1:0] sent_q;
  logic [CoreRows-1:0][CoreCols-1:0] sent;

  always_comb begin
    row_seeds = '0;
    for (int g = 0; g < Slots; g++) begin
      if (jets_o[g].valid && 32'(jets_o[g].eta) < CoreCols) row_seeds[jets_o[g].eta] = 1'b1;
    end
    sent = (row_valid_o && row_index_o == '0) ? '0 : sent_q;
    if (row_valid_o) begin
      for (int i = 0; i < CoreRows; i++) begin
        if (row_index_o == 3'(i)) sent[i] = row_seeds;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (row_valid_o) begin
      sent_q <= sent;
    end
  end

  // PROPERTIES
  for (genvar i = 0; i < CoreRows; i++) begin : g_row
    for (genvar g = 0; g < Slots; g++) begin : g_slot
      logic expected;
      logic [EtaIdxBits-1:0] column;

      always_comb begin
        expected = 1'b0;
        column   = '0;
        for (int m = 0; m < GroupCols; m++) begin
          if (g * GroupCols + m < CoreCols && seed_q[StrobeToRow+i][i][g*GroupCols+m]) begin
            expected = 1'b1;
            column   = EtaIdxBits'(g * GroupCols + m);
          end
        end
        if (rst_ni && strobe_q[StrobeToRow+i]) begin
          jet_row_on_time : assert (row_valid_o && row_index_o == 3'(i));
          jet_slot_as_specified : assert (jets_o[g].valid == expected);
          if (expected) begin
            jet_slot_position : assert (jets_o[g].eta == column && jets_o[g].phi == 3'(i));
          end
        end
      end
    end
  end

  // No two seeds of the crossing share a window, checked on every pair that
  // has been sent so far.
  for (genvar i = 0; i < CoreRows; i++) begin : g_pair_row
    for (genvar j = 0; j < CoreCols; j++) begin : g_pair_col
      for (genvar di = 0; di <= Half; di++) begin : g_down
        for (genvar dj = -Half; dj <= Half; dj++) begin : g_across
          if ((di > 0 || dj > 0) && i + di < CoreRows && j + dj >= 0 && j + dj < CoreCols)
          begin : g_later
            always_comb begin
              if (rst_ni && row_valid_o && sent[i][j]) begin
                no_two_seeds_in_window : assert (!sent[i+di][j+dj]);
              end
            end
          end
        end
      end
    end
  end

endmodule
