module dtau_row_count_props #(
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
    input dtau_pkg::dtau_xing_t                                                      xing
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned CountBits = 8;

  // SEEDS OF THE LOADED GRID
  // Seeds of each core row, counted up to and including that row
  logic [CoreRows-1:0][CountBits-1:0] seeds_loaded;

  dtau_grid_seeds #(
      .Cfg(Cfg)
  ) u_seeds (
      .grid_i     (grid),
      .survivor_i (survivor),
      .threshold_i(threshold),
      .row_seeds_o(seeds_loaded)
  );

  // The grid is loaded at R + 21, so row i leaves RowOut - 21 + i cycles later.
  localparam int unsigned LoadToRow = RowOut - 21;
  localparam int unsigned Delay = LoadToRow + CoreRows;

  logic [Delay:1]                              loaded_q;
  logic [Delay:1][CoreRows-1:0][CountBits-1:0] seeds_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else begin
      loaded_q <= {loaded_q[Delay-1:1], load};
    end
  end

  always_ff @(posedge clk_i) begin
    seeds_q <= {seeds_q[Delay-1:1], seeds_loaded};
  end

  // KEPT CLUSTERS OF THE CROSSING
  logic [CountBits-1:0] kept_q;
  logic [CountBits-1:0] kept;

  always_comb begin
    kept = (row_valid && row_index == '0) ? '0 : kept_q;
    if (row_valid) begin
      for (int slot = 0; slot < Cfg.RowKeep; slot++) kept = kept + CountBits'(clus[slot].valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid) kept_q <= kept;
  end

  // PROPERTIES
  for (genvar i = 0; i < CoreRows; i++) begin : g_row
    always_comb begin
      if (rst_n && loaded_q[LoadToRow+i]) begin
        row_after_load : assert (row_valid && row_index == 3'(i));
        row_seeds_of_grid : assert (CountBits'(xing.seeds) == seeds_q[LoadToRow+i][i]);
      end
    end
  end

  always_comb begin
    if (rst_n && row_valid) begin
      row_seeds_kept_or_counted :
      assert (CountBits'(xing.seeds) == kept + CountBits'(xing.presort_overflow));
    end
  end

endmodule
