// Cover points of plateau shapes at a local maximum of a core row.
module dtau_cover_seed_finder #(
    parameter int unsigned GridCols = 36,
    parameter int unsigned EtBits   = 9
) (
    input logic clk_i,
    input logic rst_ni,
    input logic core_i,
    input logic [GridCols-1:0] max_i,
    input logic [GridCols-1:0][EtBits-1:0] et_centre_i,
    input logic [GridCols-1:0][EtBits-1:0] et_below_i
);

  // EQUAL LATER NEIGHBOURS
  logic pair_right;
  logic pair_below;
  logic pair_diagonal;
  logic pair_anti;
  logic square;

  always_comb begin
    pair_right    = 1'b0;
    pair_below    = 1'b0;
    pair_diagonal = 1'b0;
    pair_anti     = 1'b0;
    square        = 1'b0;
    for (int c = 1; c < GridCols - 1; c++) begin
      if (core_i && max_i[c]) begin
        pair_right |= et_centre_i[c+1] == et_centre_i[c];
        pair_below |= et_below_i[c] == et_centre_i[c];
        pair_diagonal |= et_below_i[c+1] == et_centre_i[c];
        pair_anti |= et_below_i[c-1] == et_centre_i[c];
        square |= et_centre_i[c+1] == et_centre_i[c] && et_below_i[c] == et_centre_i[c]
            && et_below_i[c+1] == et_centre_i[c];
      end
    end
  end

  c_plateau_right :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_right);

  c_plateau_below :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_below);

  c_plateau_diagonal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_diagonal);

  c_plateau_anti_diagonal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pair_anti);

  c_plateau_square :
  cover property (@(posedge clk_i) disable iff (!rst_ni) square);

endmodule
