module dtau_cand_count_env #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,  // begin a crossing when allowed
    input  dtau_pkg::dtau_cluster_t [Cfg.RowKeep-1:0] clus_i,
    input  dtau_pkg::dtau_xing_t                       xing_i,
    output logic                                       row_valid_o,
    output logic [2:0]                                 row_index_o
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam logic [3:0] Spacing = 4'(CyclesPerBx);

  // ROW SCHEDULE
  // Core rows leave on consecutive cycles, one crossing at most every ten cycles.
  logic [3:0] since_start_q;
  logic       started_q;
  logic       start;

  assign start = start_i && rst_ni && (!started_q || since_start_q >= Spacing - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_start_q <= '0;
      started_q     <= 1'b0;
    end else if (start) begin
      since_start_q <= '0;
      started_q     <= 1'b1;
    end else if (since_start_q != '1) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  always_comb begin
    row_valid_o = start || (started_q && 32'(since_start_q) < CoreRows - 1);
    row_index_o = start ? '0 : 3'(since_start_q + 1'b1);
  end

  // KEPT CLUSTERS OF THE CROSSING
  logic [7:0] kept_q;
  logic [7:0] kept;

  always_comb begin
    kept = (row_valid_o && row_index_o == '0) ? '0 : kept_q;
    if (row_valid_o) begin
      for (int slot = 0; slot < Cfg.RowKeep; slot++) begin
        kept = kept + 8'(clus_i[slot].valid);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q <= '0;
    end else if (row_valid_o) begin
      kept_q <= kept;
    end
  end

  // ROW PIPELINE CONTRACT
  // Slots are filled from slot 0 in pre-sort order, each with a core tower of
  // the current row, so no two candidates of a crossing share a position.
  // The seed_count task rows proves each of these, and the row schedule
  // above, on the real row pipeline.
  for (genvar slot = 0; slot < Cfg.RowKeep; slot++) begin : g_slot
    always_comb begin
      if (clus_i[slot].valid) begin
        slot_on_current_row : assume (clus_i[slot].phi == PhiIdxBits'(row_index_o));
        slot_in_core : assume (32'(clus_i[slot].eta) < core_cols(Cfg));
        for (int other = 0; other < slot; other++) begin
          if (clus_i[other].valid) begin
            slot_column_unique : assume (clus_i[other].eta != clus_i[slot].eta);
          end
        end
      end
      if (slot + 1 < Cfg.RowKeep) begin
        if (clus_i[(slot+1)%Cfg.RowKeep].valid) begin
          slots_in_order : assume (clus_i[slot].valid
              && (clus_i[slot].seed_et > clus_i[(slot+1)%Cfg.RowKeep].seed_et
                  || (clus_i[slot].seed_et == clus_i[(slot+1)%Cfg.RowKeep].seed_et
                      && clus_i[slot].eta < clus_i[(slot+1)%Cfg.RowKeep].eta)));
        end
      end
    end
  end

  always_comb begin
    if (row_valid_o && row_index_o == 3'(CoreRows - 1)) begin
      counts_match_clusters : assume (8'(xing_i.seeds) == kept + 8'(xing_i.presort_overflow));
    end
  end

endmodule
