// Cover points of the row pipeline output: saturation, pre-sort overflow, merges and e/gamma clusters.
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

  localparam int unsigned EgShapeBits = dtau_pkg::EgShapeBits;

  logic                   saturated;
  logic                   merged;
  logic [EgShapeBits-1:0] eg_shape;
  logic                   eg_saturated;
  logic                   eg_merged;

  // With no neighbour included the cluster ET is the seed ET plus the owned
  // maxima, so any excess over the seed is merged ET.
  always_comb begin
    saturated    = 1'b0;
    merged       = 1'b0;
    eg_shape     = '0;
    eg_saturated = 1'b0;
    eg_merged    = 1'b0;
    for (int k = 0; k < int'(RowKeep); k++) begin
      if (clus_i[k].valid) begin
        saturated |= clus_i[k].iso == '1;
        merged |= clus_i[k].shape[1];
        eg_shape |= clus_i[k].eg_shape;
        eg_saturated |= clus_i[k].eg_et == '1;
        eg_merged |= clus_i[k].shape[1] && clus_i[k].eg_shape == '0 &&
            clus_i[k].eg_et > dtau_pkg::RawEtBits'(clus_i[k].seed_et);
      end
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

  // E/GAMMA CLUSTERS
  // One point per neighbour, because the points of a generate loop share one
  // name in the coverage file.
  c_eg_neighbour_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_shape[0]);

  c_eg_neighbour_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_shape[1]);

  c_eg_neighbour_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_shape[2]);

  c_eg_neighbour_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_shape[3]);

  c_eg_neighbour_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_shape[4]);

  c_eg_neighbour_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_shape[5]);

  c_eg_neighbour_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_shape[6]);

  c_eg_neighbour_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_shape[7]);

  c_eg_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_saturated);

  c_eg_merged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i && eg_merged);

endmodule
