// Cover points of the row pipeline output: saturation, pre-sort overflow and merges.
module dtau_cover_row_pipe #(
    parameter int unsigned RowKeep = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic row_valid_i,
    input logic last_row_i,
    input dtau_pkg::dtau_cluster_t [RowKeep-1:0] clus_i,
    input dtau_pkg::dtau_xing_t xing_i
);

  logic saturated;
  logic merged;

  always_comb begin
    saturated = 1'b0;
    merged    = 1'b0;
    for (int k = 0; k < int'(RowKeep); k++) begin
      saturated |= clus_i[k].valid && clus_i[k].iso == '1;
      merged |= clus_i[k].valid && clus_i[k].shape[1];
    end
  end

  c_saturated_isolation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && saturated);

  c_merged_cluster :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && merged);

  c_presort_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && last_row_i && xing_i.presort_overflow != '0);

  c_unmerged :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && last_row_i && xing_i.unmerged != '0);

endmodule
