// Crossing tag held as the exchange wrapper holds it, from R + 49 to R + 58.
module dtau_held_tag (
    input logic clk_i,
    input logic rst_ni,
    input logic xing_start_i,  // R + 45
    input dtau_pkg::dtau_tag_t xing_tag_i,  // sampled with xing_start_i
    output dtau_pkg::dtau_tag_t tag_o
);

  logic                [2:0] start_q;
  dtau_pkg::dtau_tag_t       xing_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[1:0], xing_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (xing_start_i) xing_tag_q <= xing_tag_i;
    if (start_q[2]) tag_o <= xing_tag_q;
  end

endmodule
