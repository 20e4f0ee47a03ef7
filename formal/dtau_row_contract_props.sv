module dtau_row_contract_props #(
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
  localparam logic [3:0] Spacing = 4'(CyclesPerBx);

  // ROW HISTORY
  logic       prev_valid_q;
  logic [2:0] prev_index_q;
  logic       started_q;
  logic [3:0] since_start_q;  // cycles since the last row 0, saturating
  logic       start;

  assign start = row_valid && row_index == '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q  <= 1'b0;
      prev_index_q  <= '0;
      started_q     <= 1'b0;
      since_start_q <= '0;
    end else begin
      prev_valid_q <= row_valid;
      prev_index_q <= row_index;
      if (start) begin
        started_q     <= 1'b1;
        since_start_q <= '0;
      end else if (since_start_q != '1) begin
        since_start_q <= since_start_q + 1'b1;
      end
    end
  end

  // KEPT CLUSTERS OF THE CROSSING
  logic [7:0] kept_q;
  logic [7:0] kept;

  always_comb begin
    kept = start ? '0 : kept_q;
    if (row_valid) begin
      for (int slot = 0; slot < Cfg.RowKeep; slot++) kept = kept + 8'(clus[slot].valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid) kept_q <= kept;
  end

  // ROW SCHEDULE
  always_comb begin
    if (rst_n) begin
      if (row_valid) begin
        row_in_core : assert (row_index <= LastRow);
      end
      if (row_valid && row_index != '0) begin
        row_after_previous : assert (prev_valid_q && prev_index_q + 1'b1 == row_index);
      end
      if (prev_valid_q && prev_index_q < LastRow) begin
        row_continues : assert (row_valid && row_index == prev_index_q + 1'b1);
      end
      if (start && started_q) begin
        crossings_spaced : assert (since_start_q >= Spacing - 1);
      end
    end
  end

  // SLOTS
  for (genvar slot = 0; slot < Cfg.RowKeep; slot++) begin : g_slot
    always_comb begin
      if (rst_n && clus[slot].valid) begin
        slot_on_current_row : assert (clus[slot].phi == PhiIdxBits'(row_index));
        slot_in_core : assert (32'(clus[slot].eta) < core_cols(Cfg));
        for (int other = 0; other < slot; other++) begin
          if (clus[other].valid) begin
            slot_column_unique : assert (clus[other].eta != clus[slot].eta);
          end
        end
      end
      if (slot + 1 < Cfg.RowKeep) begin
        if (rst_n && clus[(slot+1)%Cfg.RowKeep].valid) begin
          slots_in_order :
          assert (clus[slot].valid
              && (clus[slot].seed_et > clus[(slot+1)%Cfg.RowKeep].seed_et
                  || (clus[slot].seed_et == clus[(slot+1)%Cfg.RowKeep].seed_et
                      && clus[slot].eta < clus[(slot+1)%Cfg.RowKeep].eta)));
        end
      end
    end
  end

  // COUNTS
  always_comb begin
    if (rst_n && row_valid && row_index == LastRow) begin
      counts_match_clusters : assert (8'(xing.seeds) == kept + 8'(xing.presort_overflow));
    end
  end

endmodule
