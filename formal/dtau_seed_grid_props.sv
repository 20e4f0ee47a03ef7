module dtau_seed_grid_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_i,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0]                 max_i
);

  localparam int unsigned GridRows = Cfg.GridRows;
  localparam int unsigned GridCols = Cfg.GridCols;

  // GRID OF THE PREVIOUS CYCLE
  logic [GridRows-1:0][GridCols-1:0][Cfg.EtBits-1:0] et_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      et_q <= '0;
    end else begin
      et_q <= et_i;
    end
  end

  // REFERENCE MAXIMUM
  function automatic logic reference_max(int r, int c);
    logic result;
    if (r < 1 || r > GridRows - 2 || c < 1 || c > GridCols - 2) return 1'b0;
    result = et_q[r][c] != '0;
    for (int dr = -1; dr <= 1; dr++) begin
      for (int dc = -1; dc <= 1; dc++) begin
        if (dr < 0 || (dr == 0 && dc < 0)) begin
          result &= et_q[r][c] > et_q[r+dr][c+dc];
        end else if (dr > 0 || dc > 0) begin
          result &= et_q[r][c] >= et_q[r+dr][c+dc];
        end
      end
    end
    return result;
  endfunction

  // PROPERTIES
  for (genvar r = 0; r < GridRows; r++) begin : g_row
    for (genvar c = 0; c < GridCols; c++) begin : g_col
      always_comb begin
        if (rst_ni) begin
          max_as_specified : assert (max_i[r][c] == reference_max(r, c));
          if (c + 1 < GridCols) begin
            no_max_beside : assert (!(max_i[r][c] && max_i[r][c+1]));
          end
          if (r + 1 < GridRows) begin
            no_max_below : assert (!(max_i[r][c] && max_i[r+1][c]));
          end
          if (r + 1 < GridRows && c + 1 < GridCols) begin
            no_max_below_right : assert (!(max_i[r][c] && max_i[r+1][c+1]));
          end
          if (r + 1 < GridRows && c > 0) begin
            no_max_below_left : assert (!(max_i[r][c] && max_i[r+1][c-1]));
          end
        end
      end
    end
  end

endmodule
