// Cover point of the e/gamma cluster sum: a sum beyond 12 bits clamped to 4095.
module dtau_cover_eg_cluster #(
    parameter  int unsigned CoreCols = 28,
    localparam int unsigned SumBits  = dtau_pkg::RawEtBits + 2
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [CoreCols-1:0][SumBits-1:0] total_i
);

  localparam int unsigned RawEtMax = (1 << dtau_pkg::RawEtBits) - 1;

  logic clamped;

  always_comb begin
    clamped = 1'b0;
    for (int i = 0; i < int'(CoreCols); i++) begin
      clamped |= total_i[i] > SumBits'(RawEtMax);
    end
  end

  c_eg_sum_clamped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clamped);

endmodule
