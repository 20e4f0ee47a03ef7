module dtau_sums_ref #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols
) (
    input  logic [               Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] et_i,
    input  logic [  dtau_pkg::ThrBits-1:0]                           threshold_i,
    output logic [dtau_pkg::SumEtBits-1:0]                           et_o
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);

  // Row sums of the core towers above the threshold, then their total
  logic [CoreRows-1:0][SumEtBits-1:0] row_sum;

  always_comb begin
    et_o = '0;
    for (int i = 0; i < CoreRows; i++) begin
      row_sum[i] = '0;
      for (int c = Cfg.HaloCols; c < Cols - Cfg.HaloCols; c++) begin
        if (ThrBits'(et_i[Cfg.HaloRows+i][c]) > threshold_i) begin
          row_sum[i] = row_sum[i] + SumEtBits'(et_i[Cfg.HaloRows+i][c]);
        end
      end
      et_o = et_o + row_sum[i];
    end
  end

endmodule
