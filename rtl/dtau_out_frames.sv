// Frame start after the sorted lists and the output framers of their link pairs.
module dtau_out_frames #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter int unsigned Framers = 1,  // link pairs
    parameter logic [Framers-1:0][dtau_pkg::OutKindBits-1:0] Kinds = '0,  // framer f at [f]
    localparam int unsigned PairBits = $clog2(Cfg.NumOut / 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sorted_valid_i,
    input dtau_pkg::dtau_xing_t [Framers-1:0] xing_i,
    input logic [Framers-1:0][4:0] sort_overflow_i,
    input dtau_cand_pkg::dtau_lut_events_t [Framers-1:0] start_events_i,
    input dtau_cand_pkg::dtau_lut_events_t [Framers-1:0] late_events_i,
    input logic [Framers-1:0] cand_valid_i,
    input logic [Framers-1:0][PairBits-1:0] cand_index_i,
    input logic [Framers-1:0][1:0][31:0] cand_word_i,
    output logic frame_start_o,
    output dtau_pkg::dtau_link_t tx_next_o[2*Framers]
);

  // Row 0 reaches the sorted list ten cycles after the input and word 0
  // leaves eight cycles after that, from the output register behind these
  // framers.
  localparam int unsigned StartDelay = 3;

  // FRAME START
  logic [StartDelay-1:0] start_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pipe_q <= '0;
    end else begin
      start_pipe_q <= {start_pipe_q[StartDelay-2:0], sorted_valid_i};
    end
  end

  assign frame_start_o = start_pipe_q[StartDelay-1];

  // FRAMERS
  for (genvar f = 0; f < Framers; f++) begin : gen_framer
    dtau_pkg::dtau_link_t framer_tx[2];

    dtau_out_framer #(
        .Cfg (Cfg),
        .Kind(dtau_pkg::dtau_out_kind_e'(Kinds[f]))
    ) u_framer (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .frame_start_i  (frame_start_o),
        .xing_i         (xing_i[f]),
        .sort_overflow_i(sort_overflow_i[f]),
        .start_events_i (start_events_i[f]),
        .late_events_i  (late_events_i[f]),
        .cand_valid_i   (cand_valid_i[f]),
        .cand_index_i   (cand_index_i[f]),
        .cand_word_i    (cand_word_i[f]),
        .tx_next_o      (framer_tx)
    );

    assign tx_next_o[2*f]   = framer_tx[0];
    assign tx_next_o[2*f+1] = framer_tx[1];
  end

  // ASSERTIONS
  // Lint takes the reset in the disable clause for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sorted_valid_i |-> ##(StartDelay) frame_start_o)
  else $error("dtau_out_frames: frame start not %0d cycles after the sorted list", StartDelay);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   frame_start_o |-> tx_next_o[0].valid && tx_next_o[0].sof)
  else $error("dtau_out_frames: word 0 not formed with the frame start");
  /* verilator lint_on SYNCASYNCNET */

endmodule
