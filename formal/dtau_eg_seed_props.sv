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

  // The grid is loaded at R + 21 and the summary word leaves at R + 54.
  localparam int unsigned LoadToSummary = OutputOffset + 8 - 21;

  // SEEDS OF THE LOADED GRID
  function automatic logic is_max(int r, int c);
    logic result;
    result = grid[r][c] != '0;
    for (int dr = -1; dr <= 1; dr++) begin
      for (int dc = -1; dc <= 1; dc++) begin
        if (dr < 0 || (dr == 0 && dc < 0)) begin
          result &= grid[r][c] > grid[r+dr][c+dc];
        end else if (dr > 0 || dc > 0) begin
          result &= grid[r][c] >= grid[r+dr][c+dc];
        end
      end
    end
    return result;
  endfunction

  logic [7:0] seeds_loaded;

  always_comb begin
    seeds_loaded = '0;
    for (int r = Cfg.HaloRows; r < Rows - Cfg.HaloRows; r++) begin
      for (int c = Cfg.HaloCols; c < Cols - Cfg.HaloCols; c++) begin
        if (is_max(r, c) && survivor[r][c] && ThrBits'(grid[r][c]) > threshold) begin
          seeds_loaded = seeds_loaded + 1'b1;
        end
      end
    end
  end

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
