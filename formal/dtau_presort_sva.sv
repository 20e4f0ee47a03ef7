module dtau_presort_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Keep = Cfg.RowKeep,
    localparam int unsigned CoreCols = dtau_pkg::core_cols(Cfg),
    localparam int unsigned CountBits = $clog2(CoreCols + 1)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic [ CoreCols-1:0]               is_seed,
    input logic [     Keep-1:0][CoreCols-1:0] sel_o,
    input logic [CountBits-1:0]               seed_count_o,
    input logic [CountBits-1:0]               overflow_o
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic [CountBits-1:0] kept;

  always_comb begin
    kept = '0;
    for (int k = 0; k < Keep; k++) kept = kept + CountBits'(|sel_o[k]);
  end

  count_of_seeds :
  assert property (##3 seed_count_o == CountBits'($past($countones(is_seed), 3)));

  seeds_kept_or_counted :
  assert property (seed_count_o == kept + overflow_o);

  for (genvar k = 0; k < Keep; k++) begin : g_slot
    slot_one_column :
    assert property ($onehot0(sel_o[k]));

    slot_filled_in_order :
    assert property ((|sel_o[k]) == (seed_count_o > CountBits'(k)));
  end

  for (genvar c = 0; c < CoreCols; c++) begin : g_column
    logic [Keep-1:0] slots;

    for (genvar k = 0; k < Keep; k++) begin : g_slot
      assign slots[k] = sel_o[k][c];
    end

    column_in_one_slot :
    assert property ($onehot0(slots));
  end

endmodule
