// Cover points of the register block around a bank commit.
module dtau_cover_csr (
    input logic clk_i,
    input logic rst_ni,
    input logic commit_busy_i,
    input logic refused_i  // a write refused while the commit is pending
);

  // A write refused during the pending commit marks that commit.
  logic refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (!commit_busy_i) begin
      refused_q <= 1'b0;
    end else if (refused_i) begin
      refused_q <= 1'b1;
    end
  end

  c_commit_with_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(commit_busy_i) && $past(refused_q));

  c_commit_without_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(commit_busy_i) && !$past(refused_q));

endmodule
