// Cover points of the tower sums: signs of the vector sum and rounding ties.
module dtau_cover_tower_sums #(
    parameter int unsigned AccBits = 33
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     round_i,       // accumulators complete
    input logic signed                [AccBits-1:0] acc_x_i,
    input logic signed                [AccBits-1:0] acc_y_i,
    input logic                                     sums_valid_i,
    input dtau_pkg::dtau_tower_sums_t               sums_i
);

  localparam int unsigned FracBits = dtau_pkg::CoefFracBits;
  localparam logic [FracBits-1:0] Half = FracBits'(1) << (FracBits - 1);

  // A two's complement fraction of exactly one half reads the same for
  // either sign, so the sign bit tells the two ties apart.
  logic tie_x;
  logic tie_y;
  logic tie_positive;
  logic tie_negative;

  assign tie_x = acc_x_i[FracBits-1:0] == Half;
  assign tie_y = acc_y_i[FracBits-1:0] == Half;
  assign tie_positive = (tie_x && !acc_x_i[AccBits-1]) || (tie_y && !acc_y_i[AccBits-1]);
  assign tie_negative = (tie_x && acc_x_i[AccBits-1]) || (tie_y && acc_y_i[AccBits-1]);

  c_sums_ex_negative :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_i && sums_i.ex < 0);

  c_sums_ey_negative :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_i && sums_i.ey < 0);

  c_sums_round_tie_positive :
  cover property (@(posedge clk_i) disable iff (!rst_ni) round_i && tie_positive);

  c_sums_round_tie_negative :
  cover property (@(posedge clk_i) disable iff (!rst_ni) round_i && tie_negative);

endmodule
