module dtau_row_contract_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                                      clk_i,
    input logic                                      rst_n,
    input logic                                      row_valid,
    input logic                    [            2:0] row_index,
    input dtau_pkg::dtau_cluster_t [Cfg.RowKeep-1:0] clus,
    input dtau_pkg::dtau_xing_t                      xing
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam logic [2:0] LastRow = 3'(CoreRows - 1);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_n);

  // KEPT CLUSTERS OF THE CROSSING
  logic [7:0] kept_q;
  logic [7:0] kept;

  always_comb begin
    kept = (row_valid && row_index == '0) ? '0 : kept_q;
    if (row_valid) begin
      for (int slot = 0; slot < Cfg.RowKeep; slot++) kept = kept + 8'(clus[slot].valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid) kept_q <= kept;
  end

  // ROW SCHEDULE
  row_in_core :
  assert property (row_valid |-> row_index <= LastRow);

  row_after_previous :
  assert property (row_valid && row_index != '0 |-> $past(
      row_valid
  ) && $past(
      row_index
  ) + 1'b1 == row_index);

  row_continues :
  assert property (row_valid && row_index < LastRow |=> row_valid && row_index == $past(
      row_index
  ) + 1'b1);

  crossings_spaced :
  assert property (row_valid && row_index == '0 |=> !(row_valid && row_index == '0)
      [* CyclesPerBx - 1]);

  // SLOTS
  for (genvar slot = 0; slot < Cfg.RowKeep; slot++) begin : g_slot
    slot_on_current_row :
    assert property (clus[slot].valid |-> clus[slot].phi == PhiIdxBits'(row_index));

    slot_in_core :
    assert property (clus[slot].valid |-> 32'(clus[slot].eta) < core_cols(Cfg));

    for (genvar other = 0; other < slot; other++) begin : g_other
      slot_column_unique :
      assert property (clus[slot].valid && clus[other].valid |-> clus[other].eta != clus[slot].eta);
    end

    if (slot + 1 < Cfg.RowKeep) begin : g_next
      slots_in_order :
      assert property (clus[slot+1].valid |-> clus[slot].valid
          && (clus[slot].seed_et > clus[slot+1].seed_et
              || (clus[slot].seed_et == clus[slot+1].seed_et
                  && clus[slot].eta < clus[slot+1].eta)));
    end
  end

  // COUNTS
  counts_match_clusters :
  assert property (row_valid && row_index == LastRow
      |-> 8'(xing.seeds) == kept + 8'(xing.presort_overflow));

endmodule
