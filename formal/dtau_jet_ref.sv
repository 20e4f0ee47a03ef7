module dtau_jet_ref #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols,
    localparam int unsigned CoreRows = dtau_pkg::core_rows(Cfg),
    localparam int unsigned CoreCols = dtau_pkg::core_cols(Cfg)
) (
    input  logic [             Rows-1:0][    Cols-1:0][Cfg.EtBits-1:0] raw_et_i,
    input  logic [dtau_pkg::ThrBits-1:0]                               threshold_i,
    output logic [         CoreRows-1:0][CoreCols-1:0]                 seed_o,
    output logic [                  7:0]                               count_o
);

  import dtau_pkg::*;

  localparam int Half = Cfg.JetHalf;

  // Greater than every tower ahead of it in row-major order, and at least
  // every tower after it
  function automatic logic is_seed(int r, int c);
    logic result;
    result = ThrBits'(raw_et_i[r][c]) > threshold_i;
    for (int dr = -Half; dr <= Half; dr++) begin
      for (int dc = -Half; dc <= Half; dc++) begin
        if (dr < 0 || (dr == 0 && dc < 0)) begin
          result &= raw_et_i[r][c] > raw_et_i[r+dr][c+dc];
        end else if (dr > 0 || dc > 0) begin
          result &= raw_et_i[r][c] >= raw_et_i[r+dr][c+dc];
        end
      end
    end
    return result;
  endfunction

  always_comb begin
    count_o = '0;
    for (int i = 0; i < CoreRows; i++) begin
      for (int j = 0; j < CoreCols; j++) begin
        seed_o[i][j] = is_seed(Cfg.HaloRows + i, Cfg.HaloCols + j);
        count_o = count_o + 8'(seed_o[i][j]);
      end
    end
  end

endmodule
