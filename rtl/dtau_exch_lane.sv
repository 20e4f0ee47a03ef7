// Check of the neighbour tau frames on one exchange lane, with its lane state.
module dtau_exch_lane #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter int unsigned LaneIndex = 0,  // 0 and 1 below, 2 and 3 above
    localparam int unsigned Pairs = Cfg.NumOut / 2
) (
    input logic clk_i,
    input logic rst_ni,
    input dtau_pkg::dtau_link_t link_i,  // raw pins
    input logic drop_i,  // relock
    input logic test_i,  // EXCH_TEST bit
    input logic prbs_clear_i,  // to the checker
    input logic xing_start_i,  // R + 45
    // verilator lint_off UNUSEDSIGNAL
    // BX, BC0 and bank are read in R + 49, BC0, playback and the lane's mask
    // bit in R + 58.
    input dtau_pkg::dtau_tag_t tag_i,  // held from R + 49 to R + 58
    // verilator lint_on UNUSEDSIGNAL
    input logic [dtau_pkg::RegionIdBits-1:0] expect_id_i,  // read in R + 49
    output logic [Pairs-1:0][31:0] tau_o,  // word 2 + k, R + 52 + k to R + 61 + k
    output logic result_valid_o,  // R + 58
    output dtau_pkg::dtau_exch_result_t result_o,
    output dtau_pkg::dtau_exch_status_t status_o,  // events in R + 59
    output dtau_pkg::dtau_prbs_status_t prbs_status_o
);

  import dtau_pkg::*;

  localparam int unsigned Taps = ExchWindowLast - ExchWindowFirst + 1;
  localparam int unsigned HeaderDelay = ExchWindowLast + 2 - OutputOffset;  // from the tau frame start
  localparam int unsigned IndexBits = 4;
  localparam logic [IndexBits-1:0] TrailerIndex = IndexBits'(FrameWords - 1);
  localparam int unsigned FirstTauWord = 2;
  localparam logic LinkBit = 1'(LaneIndex % 2);
  localparam logic [WordBits-1:0] CrcInit = '1;
  localparam int unsigned PickCopies = 4;
  localparam int unsigned CopyBits = WordBits / PickCopies;

  // INPUT REGISTER AND DELAY
  // Tap i shows the pins of i + 1 cycles ago, so in R + 49 taps 0, 1 and 2
  // hold the window cycles R + 48, R + 47 and R + 46.
  dtau_link_t [Taps-1:0] tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= '0;
    end else begin
      tap_q <= {tap_q[Taps-2:0], link_i};
    end
  end

  // LINK TEST
  dtau_prbs_check #(
      .Cfg(Cfg)
  ) u_prbs (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .test_i  (test_i),
      .word_i  (tap_q[0]),
      .clear_i (prbs_clear_i),
      .status_o(prbs_status_o)
  );

  // CROSSING TIMELINE
  logic [HeaderDelay-1:0] start_q;  // bit i: xing_start_i i + 1 cycles ago
  logic                   header;
  logic                   masked;
  logic                   test_q;  // test bit of the cycle before, X(n) at R + 45
  logic                   test_start_q;  // X(n) from R + 46
  logic                   hold_q;  // X(n) of the crossing judged, R + 50 to R + 59

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q      <= '0;
      test_q       <= 1'b0;
      test_start_q <= 1'b0;
      hold_q       <= 1'b0;
    end else begin
      start_q <= {start_q[HeaderDelay-2:0], xing_start_i};
      test_q  <= test_i;
      if (xing_start_i) begin
        test_start_q <= test_q;
      end
      if (header) begin
        hold_q <= test_start_q;
      end
    end
  end

  assign header = start_q[HeaderDelay-1];
  assign masked = tag_i.exch_mask[LaneIndex];

  // HEADER CHOICE
  // The choice is made one cycle ahead from the taps as they will stand at
  // the header, and the pins for tap 0, so the tap select leaves a flop and
  // stays off the front of the CRC tree. The latest start in the window wins.
  logic [Taps-1:0] next_starts;
  logic [Taps-1:0] next_pick;
  logic [Taps-1:0] pick_q;
  logic            header_ahead;

  assign header_ahead = start_q[HeaderDelay-2];

  always_comb begin
    next_pick = '0;
    for (int i = Taps - 1; i >= 0; i--) begin
      next_starts[i] = (i == 0) ? (link_i.valid && link_i.sof)
          : (tap_q[i-1].valid && tap_q[i-1].sof);
      if (next_starts[i]) begin
        next_pick    = '0;
        next_pick[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else if (header_ahead) begin
      pick_q <= next_pick;
    end
  end

  // WORD READ
  logic [WordBits-1:0] word;
  logic                word_valid;
  logic                word_sof;

  always_comb begin
    word       = '0;
    word_valid = 1'b0;
    word_sof   = 1'b0;
    for (int i = 0; i < Taps; i++) begin
      word       = word | ({WordBits{pick_q[i]}} & tap_q[i].data);
      word_valid = word_valid | (pick_q[i] && tap_q[i].valid);
      word_sof   = word_sof | (pick_q[i] && tap_q[i].sof);
    end
  end

  // WORD SEQUENCE
  logic                 checking_q;  // words 1 to 9 of a frame follow
  logic [IndexBits-1:0] index_q;  // index of the word read in this cycle
  logic                 trailer;

  assign trailer = checking_q && (index_q == TrailerIndex);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
      index_q    <= '0;
    end else if (header) begin
      checking_q <= 1'b1;
      index_q    <= IndexBits'(1);
    end else if (checking_q) begin
      checking_q <= !trailer;
      index_q    <= trailer ? '0 : index_q + IndexBits'(1);
    end
  end

  // HEADER CHECKS
  logic window_q;
  logic id_ok_q;
  logic bx_ok_q;
  logic playback_q;
  logic bank_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q   <= 1'b0;
      id_ok_q    <= 1'b0;
      bx_ok_q    <= 1'b0;
      playback_q <= 1'b0;
      bank_ok_q  <= 1'b0;
    end else if (header) begin
      window_q <= pick_q == '0;
      id_ok_q    <= (word[OutHdrKindLsb+:OutKindBits] == KindTau)
          && (word[OutHdrLinkBit] == LinkBit)
          && (word[OutHdrRegionLsb+:RegionIdBits] == expect_id_i);
      bx_ok_q <= (word[HdrBxLsb+:BxBits] == tag_i.bx) && (word[HdrBc0Bit] == tag_i.bc0);
      playback_q <= word[OutHdrPlaybackBit];
      bank_ok_q <= word[OutHdrBankBit] == tag_i.bank;
    end
  end

  // CRC WORD READ
  // The CRC input reads the taps through kept copies of the pick, each
  // feeding eight bits, because pick_q alone drove 36 loads in front of the
  // XOR tree. The copies load exactly as pick_q does.
  logic [WordBits-1:0] crc_word;

  for (genvar copy = 0; copy < PickCopies; copy++) begin : gen_crc_pick
    (* keep *) logic [Taps-1:0] pick_copy_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_copy_q <= '0;
      end else if (header_ahead) begin
        pick_copy_q <= next_pick;
      end
    end

    always_comb begin
      crc_word[copy*CopyBits+:CopyBits] = '0;
      for (int i = 0; i < Taps; i++) begin
        crc_word[copy*CopyBits+:CopyBits] = crc_word[copy*CopyBits+:CopyBits] |
            ({CopyBits{pick_copy_q[i]}} & tap_q[i].data[copy*CopyBits+:CopyBits]);
      end
    end

    // The reset only disables the check, it is not sampled as data.
    // verilator lint_off SYNCASYNCNET
    a_pick_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick_copy_q == pick_q);
    // verilator lint_on SYNCASYNCNET
  end

  // FRAMING AND CRC
  // The CRC seed is all ones, so the header ORs into the register instead
  // of a select in front of the XOR tree.
  logic                framing_q;
  logic                framing_fail;
  logic [WordBits-1:0] crc_q;
  logic [WordBits-1:0] crc_next;

  assign framing_fail = checking_q && (!word_valid || word_sof);

  dtau_crc32 #(
      .Cfg(Cfg)
  ) u_crc (
      .crc_i (crc_q | {WordBits{header}}),
      .data_i(crc_word),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      framing_q <= 1'b0;
      crc_q     <= CrcInit;
    end else if (header) begin
      framing_q <= 1'b0;
      crc_q     <= crc_next;
    end else if (checking_q && !trailer) begin
      framing_q <= framing_q || framing_fail;
      crc_q     <= crc_next;
    end
  end

  // TAU CAPTURE
  for (genvar k = 0; k < Pairs; k++) begin : gen_tau
    always_ff @(posedge clk_i) begin
      if (checking_q && (index_q == IndexBits'(FirstTauWord + k))) begin
        tau_o[k] <= word;
      end
    end
  end

  // TRAILER CLASS
  dtau_exch_class_e frame_class;

  always_comb begin
    if (window_q) begin
      frame_class = ExchWindow;
    end else if (framing_q || framing_fail) begin
      frame_class = ExchFraming;
    end else if (word != ~crc_q) begin
      frame_class = ExchCrc;
    end else if (!id_ok_q) begin
      frame_class = ExchId;
    end else if (!bx_ok_q) begin
      frame_class = ExchBx;
    end else if (playback_q) begin
      frame_class = ExchPlayback;
    end else if (!bank_ok_q) begin
      frame_class = ExchBank;
    end else begin
      frame_class = ExchGood;
    end
  end

  // LANE STATE
  dtau_link_state_e state;
  logic             load;
  dtau_link_state_e state_aligned;
  dtau_link_state_e state_next;
  logic             frame_good;
  logic             frame_bad;
  logic             counted;
  logic             down_event;

  assign frame_good = frame_class == ExchGood;
  assign frame_bad  = !frame_good && (frame_class != ExchPlayback) && (frame_class != ExchBank);

  dtau_lane_state #(
      .Cfg(Cfg)
  ) u_state (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drop_i       (drop_i),
      .hold_i       (trailer && hold_q),
      .align_i      (trailer && tag_i.bc0),
      .align_found_i(!window_q),
      .align_moved_i(1'b0),
      .align_lost_i (1'b0),
      .update_i     (trailer),
      .good_i       (frame_good),
      .bad_i        (frame_bad),
      .fatal_i      (frame_class == ExchBx),
      .load_o       (load),
      .state_o      (state),
      .aligned_o    (state_aligned),
      .next_o       (state_next),
      .counted_o    (counted),
      .down_o       (down_event)
  );

  // RESULT
  assign result_valid_o = trailer;
  assign result_o.state = state_aligned;
  assign result_o.cls = frame_class;
  assign result_o.used = trailer && (state_aligned == LinkUp) && frame_good && !masked && !tag_i.playback;

  // STATUS
  // The events and the last class stop in the first cycle of the test bit,
  // and also hold for a crossing under test whose bit has since been
  // cleared.
  logic events_on;

  assign events_on = !test_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '0;
    end else begin
      status_o.state       <= state_next;
      status_o.ev_window   <= events_on && counted && (frame_class == ExchWindow);
      status_o.ev_framing  <= events_on && counted && (frame_class == ExchFraming);
      status_o.ev_crc      <= events_on && counted && (frame_class == ExchCrc);
      status_o.ev_id       <= events_on && counted && (frame_class == ExchId);
      status_o.ev_bx       <= events_on && counted && (frame_class == ExchBx);
      status_o.ev_playback <= events_on && counted && (frame_class == ExchPlayback);
      status_o.ev_bank     <= events_on && counted && (frame_class == ExchBank);
      status_o.ev_down     <= events_on && down_event;
      if (trailer) begin
        status_o.masked <= masked;
      end
      if (trailer && events_on && !hold_q) begin
        status_o.last_cls <= frame_class;
      end
    end
  end

  // ASSERTIONS
  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  a_first_word_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header |=> checking_q && (index_q == IndexBits'(1)));

  a_word_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      checking_q && !trailer |=> checking_q && (index_q == $past(
      index_q
  ) + IndexBits'(1)));

  a_pick_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_q));

  a_header_between_frames :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header |-> !checking_q);

  a_result_with_trailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> $past(
      header, FrameWords - 1
  ));

  a_used_when_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.used |-> result_valid_o && (result_o.cls == ExchGood)
      && (result_o.state == LinkUp) && !masked && !tag_i.playback);

  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        status_o.ev_window,
        status_o.ev_framing,
        status_o.ev_crc,
        status_o.ev_id,
        status_o.ev_bx,
        status_o.ev_playback,
        status_o.ev_bank
      }
  ));

  a_tag_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header |=> $stable(
      tag_i
  ) [* FrameWords - 1]);

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state inside {LinkDown, LinkAligning, LinkUp})
      && (status_o.state inside {LinkDown, LinkAligning, LinkUp}));

  a_align_from_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> state == LinkDown);

  a_quiet_under_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) test_i |=> !(status_o.ev_window
      || status_o.ev_framing || status_o.ev_crc || status_o.ev_id || status_o.ev_bx
      || status_o.ev_playback || status_o.ev_bank || status_o.ev_down));

  a_held_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trailer && hold_q |-> !result_o.used && (result_o.state == LinkDown) ##1
      (state == LinkDown) && $stable(
      status_o.last_cls
  ));

  a_status_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_o.state == state);
  // verilator lint_on SYNCASYNCNET

endmodule
