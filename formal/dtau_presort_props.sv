module dtau_presort_props #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Keep = Cfg.RowKeep,
    localparam int unsigned CoreCols = dtau_pkg::core_cols(Cfg),
    localparam int unsigned CountBits = $clog2(CoreCols + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [ CoreCols-1:0]               is_seed,       // stage 1 input
    input logic [     Keep-1:0][CoreCols-1:0] sel_o,
    input logic [CountBits-1:0]               seed_count_o,
    input logic [CountBits-1:0]               overflow_o
);

  // SEEDS OF THE ROW THREE CYCLES AGO
  logic [2:0][CountBits-1:0] seeds_q;
  logic [CountBits-1:0] seeds;

  always_comb begin
    seeds = '0;
    for (int c = 0; c < CoreCols; c++) seeds = seeds + CountBits'(is_seed[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seeds_q <= '0;
    end else begin
      seeds_q <= {seeds_q[1:0], seeds};
    end
  end

  // PROPERTIES
  logic [CountBits-1:0] kept;

  always_comb begin
    kept = '0;
    for (int k = 0; k < Keep; k++) kept = kept + CountBits'(|sel_o[k]);
  end

  always_comb begin
    if (rst_ni) begin
      count_of_seeds : assert (seed_count_o == seeds_q[2]);
      seeds_kept_or_counted : assert (seed_count_o == kept + overflow_o);
    end
  end

  for (genvar k = 0; k < Keep; k++) begin : g_slot
    always_comb begin
      if (rst_ni) begin
        slot_one_column : assert ((sel_o[k] & (sel_o[k] - 1'b1)) == '0);
        slot_filled_in_order : assert ((|sel_o[k]) == (seed_count_o > CountBits'(k)));
      end
    end
  end

  for (genvar c = 0; c < CoreCols; c++) begin : g_column
    logic [Keep-1:0] slots;

    for (genvar k = 0; k < Keep; k++) begin : g_slot
      assign slots[k] = sel_o[k][c];
    end

    always_comb begin
      if (rst_ni) begin
        column_in_one_slot : assert ((slots & (slots - 1'b1)) == '0);
      end
    end
  end

endmodule
