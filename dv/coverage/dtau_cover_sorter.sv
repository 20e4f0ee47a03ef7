// Cover point of the sort overflow.
module dtau_cover_sorter (
    input logic clk_i,
    input logic rst_ni,
    input logic sorted_valid_i,
    input logic [4:0] sort_overflow_i
);

  c_sort_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sorted_valid_i && sort_overflow_i != '0);

endmodule
