module dtau_grid_seeds #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols,
    localparam int unsigned CoreRows = dtau_pkg::core_rows(Cfg)
) (
    input logic [Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] grid_i,
    input logic [Rows-1:0][Cols-1:0] survivor_i,
    input logic [dtau_pkg::ThrBits-1:0] threshold_i,
    output logic [CoreRows-1:0][7:0] row_seeds_o  // up to and including the row
);

  import dtau_pkg::*;

  function automatic logic is_max(int r, int c);
    logic result;
    result = grid_i[r][c] != '0;
    for (int dr = -1; dr <= 1; dr++) begin
      for (int dc = -1; dc <= 1; dc++) begin
        if (dr < 0 || (dr == 0 && dc < 0)) begin
          result &= grid_i[r][c] > grid_i[r+dr][c+dc];
        end else if (dr > 0 || dc > 0) begin
          result &= grid_i[r][c] >= grid_i[r+dr][c+dc];
        end
      end
    end
    return result;
  endfunction

  always_comb begin
    for (int i = 0; i < CoreRows; i++) begin
      row_seeds_o[i] = (i == 0) ? '0 : row_seeds_o[i-1];
      for (int c = Cfg.HaloCols; c < Cols - Cfg.HaloCols; c++) begin
        if (is_max(
                Cfg.HaloRows + i, c
            ) && survivor_i[Cfg.HaloRows+i][c] &&
                ThrBits'(grid_i[Cfg.HaloRows+i][c]) > threshold_i) begin
          row_seeds_o[i] = row_seeds_o[i] + 1'b1;
        end
      end
    end
  end

endmodule
