// Cover points of the output test edges, bound into every output stage.
module dtau_cover_out_stage (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 test_i,
    input logic                 inject_i,
    input logic                 waiting_i,
    input dtau_pkg::dtau_link_t frame_i
);

  logic test_q;
  logic word0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q <= 1'b0;
    end else begin
      test_q <= test_i;
    end
  end

  assign word0 = frame_i.valid && frame_i.sof;

  // OUT_TEST EDGES
  c_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) test_i && !test_q);

  c_set_while_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) test_i && !test_q && waiting_i);

  c_clear_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !test_i && test_q && !word0 ##1 !test_i && frame_i.valid && !frame_i.sof);

  c_clear_at_word0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !test_i && test_q && word0);

  c_resume_after_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !test_i && !test_q && waiting_i && word0);

  // INJECT
  c_inject :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inject_i && test_i);

  c_inject_ignored :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inject_i && !test_i);

endmodule
