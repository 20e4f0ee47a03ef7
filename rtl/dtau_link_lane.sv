// One input link lane: receiver, elastic buffer, release and link state.
module dtau_link_lane #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter int unsigned LaneIndex = 0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  dtau_pkg::dtau_link_t               link_i,
    input  dtau_pkg::dtau_rel_t                rel_i,
    input  logic                               drop_i,
    input  logic                        [ 1:0] mask_i,
    input  logic                               test_i,              // LINK_TEST bit
    input  logic                               prbs_clear_i,        // to the checker
    output logic                        [31:0] word_o,
    output logic                               word_valid_o,
    output logic                        [ 2:0] word_index_o,
    output logic                               col_valid_o,
    output logic                               col_valid_strobe_o,
    output dtau_pkg::dtau_lane_status_t        status_o,
    output dtau_pkg::dtau_prbs_status_t        prbs_status_o
);

  import dtau_pkg::*;

  localparam logic [3:0] FirstPayloadPhase = 4'd1;
  localparam logic [3:0] LastPayloadPhase = 4'(PayloadWords);

  // RECEIVER
  dtau_link_t            in_word;
  logic                  in_bc0;
  logic           [31:0] entry_data;
  logic                  entry_valid;
  logic                  entry_sof;
  logic                  entry_trailer;
  dtau_rx_class_e        entry_class;

  dtau_link_rx #(
      .Cfg      (Cfg),
      .LaneIndex(LaneIndex)
  ) u_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_i         (link_i),
      .in_o           (in_word),
      .in_bc0_o       (in_bc0),
      .entry_data_o   (entry_data),
      .entry_valid_o  (entry_valid),
      .entry_sof_o    (entry_sof),
      .entry_trailer_o(entry_trailer),
      .entry_class_o  (entry_class)
  );

  // ELASTIC BUFFER
  logic                  load;
  logic           [31:0] rd_data;
  logic                  rd_valid;
  logic                  rd_sof;
  logic                  rd_trailer;
  dtau_rx_class_e        rd_class;
  logic                  in_window;
  logic                  at_anchor;

  dtau_deskew #(
      .Cfg(Cfg)
  ) u_deskew (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_bc0_i    (in_bc0),
      .wr_data_i   (entry_data),
      .wr_valid_i  (entry_valid),
      .wr_sof_i    (entry_sof),
      .wr_trailer_i(entry_trailer),
      .wr_class_i  (entry_class),
      .load_i      (load),
      .rd_data_o   (rd_data),
      .rd_valid_o  (rd_valid),
      .rd_sof_o    (rd_sof),
      .rd_trailer_o(rd_trailer),
      .rd_class_o  (rd_class),
      .in_window_o (in_window),
      .at_anchor_o (at_anchor)
  );

  // LINK STATE
  dtau_link_fsm #(
      .Cfg(Cfg)
  ) u_fsm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rel_i             (rel_i),
      .drop_i            (drop_i),
      .test_i            (test_i),
      .mask_i            (mask_i),
      .in_window_i       (in_window),
      .at_anchor_i       (at_anchor),
      .rd_bx_i           (rd_data[HdrBxLsb+:BxBits]),
      .rd_valid_i        (rd_valid),
      .rd_sof_i          (rd_sof),
      .rd_trailer_i      (rd_trailer),
      .rd_class_i        (rd_class),
      .load_o            (load),
      .col_valid_o       (col_valid_o),
      .col_valid_strobe_o(col_valid_strobe_o),
      .status_o          (status_o)
  );

  // LINK TEST
  dtau_prbs_check #(
      .Cfg(Cfg)
  ) u_prbs (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .test_i  (test_i),
      .word_i  (in_word),
      .clear_i (prbs_clear_i),
      .status_o(prbs_status_o)
  );

  // PAYLOAD RELEASE
  logic payload_phase;

  assign payload_phase = rel_i.active
      && (rel_i.phase >= FirstPayloadPhase) && (rel_i.phase <= LastPayloadPhase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_o <= 1'b0;
      word_index_o <= '0;
    end else begin
      word_valid_o <= payload_phase;
      word_index_o <= 3'(rel_i.phase - FirstPayloadPhase);
    end
  end

  always_ff @(posedge clk_i) begin
    word_o <= rd_data;
  end

  // ASSERTIONS
  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  a_index_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o && (word_index_o != 3'(PayloadWords - 1)) |=>
      word_valid_o && (word_index_o == $past(
      word_index_o
  ) + 3'd1));

  a_strobe_after_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_valid_strobe_o |-> $past(
      word_valid_o
  ) && ($past(
      word_index_o
  ) == 3'(PayloadWords - 1)));
  // verilator lint_on SYNCASYNCNET

endmodule
