module dtau_jet_seeds_sva #(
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

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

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

  // Each slot holds the seed of its column group, at its row and column.
  function automatic logic row_as_specified(logic [CoreCols-1:0] seeds, logic [2:0] row,
                                            dtau_jet_t [Slots-1:0] jets);
    logic result;
    logic expected;
    logic [EtaIdxBits-1:0] column;
    result = 1'b1;
    for (int g = 0; g < Slots; g++) begin
      expected = 1'b0;
      column   = '0;
      for (int m = 0; m < GroupCols; m++) begin
        if (g * GroupCols + m < CoreCols && seeds[g*GroupCols+m]) begin
          expected = 1'b1;
          column   = EtaIdxBits'(g * GroupCols + m);
        end
      end
      result &= jets[g].valid == expected;
      if (expected) result &= jets[g].eta == column && jets[g].phi == row;
    end
    return result;
  endfunction

  property rows_as_specified(int unsigned row);
    logic [CoreCols-1:0] seeds;
    (xing_valid_i,
    seeds = seed_ref[row]
    ) |-> ##(StrobeToRow+row) row_valid_o && row_index_o == 3'(row) && row_as_specified(
        seeds, 3'(row), jets_o
    );
  endproperty

  for (genvar row = 0; row < CoreRows; row++) begin : g_row
    jet_slot_as_specified :
    assert property (rows_as_specified(row));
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

  function automatic logic window_clear(logic [CoreRows-1:0][CoreCols-1:0] seeds);
    logic result;
    result = 1'b1;
    for (int i = 0; i < CoreRows; i++) begin
      for (int j = 0; j < CoreCols; j++) begin
        for (int di = 0; di <= Half; di++) begin
          for (int dj = -Half; dj <= Half; dj++) begin
            if ((di > 0 || dj > 0) && i + di < CoreRows && j + dj >= 0 && j + dj < CoreCols) begin
              result &= !(seeds[i][j] && seeds[i+di][j+dj]);
            end
          end
        end
      end
    end
    return result;
  endfunction

  no_two_seeds_in_window :
  assert property (row_valid_o |-> window_clear(sent));

endmodule
