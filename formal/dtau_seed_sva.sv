module dtau_seed_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols
) (
    input logic                                                                      clk_i,
    input logic                                                                      rst_n,
    input logic                                                                      load,
    input logic                    [             Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] grid,
    input logic                    [             Rows-1:0][Cols-1:0]                 survivor,
    input logic                    [dtau_pkg::ThrBits-1:0]                           threshold,
    input logic                                                                      row_valid,
    input logic                    [                  2:0]                           row_index,
    input dtau_pkg::dtau_cluster_t [      Cfg.RowKeep-1:0]                           clus,
    input dtau_pkg::dtau_xing_t                                                      xing,
    input dtau_pkg::dtau_link_t                                                      link_tx_o[2]
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);

  // Load of the grid (R + 21) to row 0 (R + RowOut) and to the summary word
  // (R + OutputOffset + 8)
  localparam int unsigned LoadToRow = RowOut - 21;
  localparam int unsigned LoadToSummary = OutputOffset + 8 - 21;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_n);

  // SEEDS OF THE LOADED GRID
  // Seeds of each core row, counted up to and including that row
  logic [CoreRows-1:0][7:0] row_seeds;
  logic [         7:0]      seeds_loaded;

  dtau_grid_seeds #(
      .Cfg(Cfg)
  ) u_seeds (
      .grid_i     (grid),
      .survivor_i (survivor),
      .threshold_i(threshold),
      .row_seeds_o(row_seeds)
  );

  assign seeds_loaded = row_seeds[CoreRows-1];

  // Clusters kept so far in the crossing
  logic [7:0] kept_q;
  logic [7:0] kept;

  always_comb begin
    kept = (row_valid && row_index == '0) ? '0 : kept_q;
    if (row_valid) begin
      for (int slot = 0; slot < Cfg.RowKeep; slot++) kept = kept + 8'(clus[slot].valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid) kept_q <= kept;
  end

  function automatic logic [4:0] valid_count(logic [31:0] first, logic [31:0] second);
    return 5'(first[CandValidBit]) + 5'(second[CandValidBit]);
  endfunction

  function automatic logic [7:0] summary_total(logic [31:0] summary);
    return 8'(summary[18:14]) + 8'(summary[13:7]);
  endfunction

  // PROPERTIES
  property seeds_in_summary;
    logic [7:0] seeds;
    (load,
    seeds = seeds_loaded
    ) |-> ##LoadToSummary link_tx_o[0].valid && 8'(link_tx_o[0].data[6:0]) == seeds;
  endproperty

  // Words 2 to 7 of both links carry the sent candidates, word 8 of link 0
  // the seed count and both overflow counts.
  property seeds_in_frame;
    logic [7:0] sent;
    (link_tx_o[0].sof,
    sent = '0
    ) ##2 (1,
    sent += 8'(valid_count(link_tx_o[0].data, link_tx_o[1].data))
    ) [* 6] ##1 1 |-> 8'(link_tx_o[0].data[6:0]) == sent + summary_total(
        link_tx_o[0].data
    );
  endproperty

  property rows_in_order(int unsigned row);
    logic [7:0] seeds;
    (load,
    seeds = row_seeds[row]
    ) |-> ##(LoadToRow+row) row_valid && row_index == 3'(row) && 8'(xing.seeds) == seeds;
  endproperty

  for (genvar row = 0; row < CoreRows; row++) begin : g_row
    row_seeds_of_grid :
    assert property (rows_in_order(row));
  end

  row_seeds_kept_or_counted :
  assert property (row_valid |-> 8'(xing.seeds) == kept + 8'(xing.presort_overflow));

  seeds_of_grid :
  assert property (seeds_in_summary);

  seeds_conserved :
  assert property (seeds_in_frame);

endmodule
