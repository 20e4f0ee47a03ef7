module dtau_grid_hold_env #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Rows = Cfg.GridRows,
    localparam int unsigned Cols = Cfg.GridCols
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      xing_valid_i,
    input logic [Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] raw_et_i,
    input logic [Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] et_i,
    input logic [Rows-1:0][Cols-1:0]                 valid_i
);

  import dtau_pkg::*;

  // CROSSING SCHEDULE
  // The pile-up stage shows a crossing from its strobe for ten cycles, and
  // crossings are at least ten cycles apart.
  logic [CyclesPerBx-2:0] since_q;  // bit d: strobe d + 1 cycles ago
  logic [Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] raw_q;
  logic [Rows-1:0][Cols-1:0][Cfg.EtBits-1:0] et_q;
  logic [Rows-1:0][Cols-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else begin
      since_q <= {since_q[CyclesPerBx-3:0], xing_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    raw_q   <= raw_et_i;
    et_q    <= et_i;
    valid_q <= valid_i;
  end

  always_comb begin
    if (!rst_ni) begin
      no_strobe_in_reset : assume (!xing_valid_i);
    end
    if (|since_q) begin
      strobes_apart : assume (!xing_valid_i);
      raw_held : assume (raw_et_i == raw_q);
      et_held : assume (et_i == et_q);
      valid_held : assume (valid_i == valid_q);
    end
  end

endmodule
