// Cover points of merge chains in the veto resolution.
module dtau_cover_veto #(
    parameter int unsigned Rows = 16,
    parameter int unsigned Cols = 36,
    parameter int unsigned WinSlots = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic finish_i,
    input logic [Rows-1:0][Cols-1:0] max_i,
    input logic [Rows-1:0][Cols-1:0] survivor_i,
    input logic [Rows-1:0][Cols-1:0] suppressed_i,
    input logic [Rows-1:0][Cols-1:0][WinSlots-1:0] outranked_i
);

  // Slots 0 to 2 are the window row above, 3 to 5 the row below.
  function automatic logic slot_suppressed(int r, int c, int k, logic [Rows-1:0][Cols-1:0] map);
    int row = (k < 3) ? r - 2 : r + 2;
    int col = c + k % 3 - 1;
    if (row < 0 || row >= int'(Rows) || col < 0 || col >= int'(Cols)) return 1'b0;
    return map[row][col];
  endfunction

  // CHAINS
  logic merged;
  logic chain;
  logic two_owners;
  logic undecided;

  always_comb begin
    merged = |suppressed_i;
    chain = 1'b0;
    two_owners = 1'b0;
    for (int r = 0; r < int'(Rows); r++) begin
      for (int c = 0; c < int'(Cols); c++) begin
        for (int k = 0; k < int'(WinSlots); k++) begin
          // A survivor whose better neighbour was itself suppressed
          chain |= survivor_i[r][c] && outranked_i[r][c][k] && slot_suppressed(
              r, c, k, suppressed_i
          );
        end
        // A suppressed maximum with more than one surviving neighbour of higher rank
        two_owners |= suppressed_i[r][c] && !$onehot0(
            outranked_i[r][c] &{slot_suppressed(
                r, c, 5, survivor_i
            ), slot_suppressed(
                r, c, 4, survivor_i
            ), slot_suppressed(
                r, c, 3, survivor_i
            ), slot_suppressed(
                r, c, 2, survivor_i
            ), slot_suppressed(
                r, c, 1, survivor_i
            ), slot_suppressed(
                r, c, 0, survivor_i
            )}
        );
      end
    end
    undecided = |(max_i & ~survivor_i & ~suppressed_i);
  end

  c_merge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish_i && merged);

  c_merge_chain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish_i && chain);

  c_owner_choice :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish_i && two_owners);

  c_chain_beyond_passes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) finish_i && undecided);

endmodule
