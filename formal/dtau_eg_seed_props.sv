module dtau_eg_seed_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols
) (
    input logic                                                                   clk_i,
    input logic                                                                   rst_n,
    input logic                                                                   load,
    input logic                 [             Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] grid,
    input logic                 [             Rows-1:0][Cols-1:0]                 survivor,
    input logic                 [dtau_pkg::ThrBits-1:0]                           threshold,
    input dtau_pkg::dtau_link_t [                  1:0]                           link_tx
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);

  // The grid is loaded at R + 21 and the summary word leaves at R + 54.
  localparam int unsigned LoadToSummary = OutputOffset + 8 - 21;

  // SEEDS OF THE LOADED GRID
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

  logic [LoadToSummary:1]      loaded_q;
  logic [LoadToSummary:1][7:0] seeds_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= '0;
    end else begin
      loaded_q <= {loaded_q[LoadToSummary-1:1], load};
    end
  end

  always_ff @(posedge clk_i) begin
    seeds_q <= {seeds_q[LoadToSummary-1:1], seeds_loaded};
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && loaded_q[LoadToSummary]) begin
      eg_summary_at_offset : assert (link_tx[0].valid);
      eg_seeds_of_grid : assert (8'(link_tx[0].data[6:0]) == seeds_q[LoadToSummary]);
    end
  end

endmodule
