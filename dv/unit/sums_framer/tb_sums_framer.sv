module tb_sums_framer;

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned Crossings = 300;
  localparam int unsigned SummaryStep = 8;
  localparam logic [SumVecBits-1:0] VecMin = {1'b1, {(SumVecBits - 1) {1'b0}}};
  localparam logic [SumVecBits-1:0] VecMax = {1'b0, {(SumVecBits - 1) {1'b1}}};
  localparam string DumpName = "frames.txt";

  // DUT
  logic                   clk;
  logic                   rst_n;
  logic                   frame_start;
  dtau_xing_t             xing;
  logic             [4:0] sort_overflow;
  dtau_lut_events_t       start_events;
  dtau_lut_events_t       late_events;
  dtau_tower_sums_t       tower;
  dtau_jet_sums_t         jet;
  dtau_link_t             link_tx;
  dtau_link_t             link_next;

  dtau_sums_framer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .frame_start_i  (frame_start),
      .xing_i         (xing),
      .sort_overflow_i(sort_overflow),
      .start_events_i (start_events),
      .late_events_i  (late_events),
      .tower_i        (tower),
      .jet_i          (jet),
      .tx_next_o      (link_next)
  );

  // The framer hands out its next word, so the bench registers it as the
  // output stage does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_tx <= '0;
    end else begin
      link_tx <= link_next;
    end
  end

  // CLOCK, DUMP AND COUNTERS
  int cycle;
  int starts[$];
  int frames_seen;
  int frames_sent;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  `include "unit_dump.svh"

  // STIMULUS
  function automatic logic [SumVecBits-1:0] random_vec();
    int pick;
    pick = $urandom_range(7);
    case (pick)
      0: return VecMin;
      1: return VecMax;
      2: return '0;
      3: return '1;
      4: return SumVecBits'($urandom_range(255) - 128);
      default: return SumVecBits'($urandom);
    endcase
  endfunction

  // Signed value of a vector sum for the dump
  function automatic int signed_value(logic [SumVecBits-1:0] value);
    return int'({{(32 - SumVecBits) {value[SumVecBits-1]}}, value});
  endfunction

  function automatic logic [SumEtBits-1:0] random_et();
    case ($urandom_range(
        3
    ))
      0: return '0;
      1: return '1;
      default: return SumEtBits'($urandom);
    endcase
  endfunction

  function automatic dtau_xing_t random_xing();
    return dtau_xing_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  // Values outside their read cycles are noise, so a read in the wrong cycle
  // shows in the frame.
  task automatic drive_frame(input int gap, input int reset_step);
    dtau_xing_t info;
    logic [4:0] overflow;
    dtau_lut_events_t early;
    dtau_lut_events_t late;
    dtau_tower_sums_t tower_sums;
    dtau_jet_sums_t jet_sums;

    info = random_xing();
    if (info.tag.bc0) info.tag.bx = '0;
    case ($urandom_range(
        3
    ))
      0: info.link_valid = '1;
      1: info.link_valid = '0;
      default: info.link_valid = {4'($urandom), 32'($urandom)};
    endcase
    overflow = ($urandom_range(1) == 1) ? 5'($urandom) : '0;
    early = 6'($urandom);
    late = 6'($urandom);
    tower_sums.et = random_et();
    tower_sums.ex = random_vec();
    tower_sums.ey = random_vec();
    jet_sums.ht = random_et();
    jet_sums.mhtx = random_vec();
    jet_sums.mhty = random_vec();
    jet_sums.ht_count = HtCountBits'($urandom);

    $fdisplay(dump, "X %0d %0d %0d %0d %h %0d %0d %h %h %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              info.tag.bx, info.tag.bc0, info.tag.bank, info.tag.lut_ready, info.link_valid,
              info.seeds, overflow, early, late, tower_sums.et, signed_value(tower_sums.ex),
              signed_value(tower_sums.ey), jet_sums.ht, signed_value(jet_sums.mhtx), signed_value(
              jet_sums.mhty), jet_sums.ht_count, info.tag.region_id, info.tag.playback,
              reset_step >= 0);

    for (
        int step = 0; step < FrameWords + gap || (reset_step >= 0 && step <= reset_step + 3); step++
    ) begin
      @(negedge clk);
      if (step == reset_step) rst_n = 1'b0;
      if (step == reset_step + 3) rst_n = 1'b1;
      frame_start = (step == 0);
      xing = (step == 0) ? info : random_xing();
      sort_overflow = (step == 0) ? overflow : 5'($urandom);
      start_events = (step == 0) ? early : 6'($urandom);
      late_events = (step == SummaryStep) ? late : 6'($urandom);
      tower = (step >= SumsWordEt && step <= SumsWordEy) ? tower_sums
          : dtau_tower_sums_t'({$urandom, $urandom});
      jet = (step >= SumsWordHt && step <= SummaryStep) ? jet_sums
          : dtau_jet_sums_t'({$urandom, $urandom});
      if (step == 0) begin
        starts.push_back(cycle);
        frames_sent++;
      end
    end
  endtask

  // OUTPUT MONITOR
  // Word 0 must leave the cycle after the start, valid must stay high for
  // exactly the ten words of each frame, and reset must drop valid at once.
  int word_count;
  int frame_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      // The first edge may see the reset before the flops have taken it.
      if (cycle > 0 && (link_tx.valid !== 1'b0 || link_tx.sof !== 1'b0)) begin
        fail("valid or sof high in reset");
      end
      if (word_count != 0) $fdisplay(dump, "A");
      word_count = 0;
    end else begin
      if (link_tx.valid) $fdisplay(dump, "O %0d %h", link_tx.sof, link_tx.data);
      if ($isunknown({link_tx.valid, link_tx.sof})) fail("unknown valid or sof");
      if (link_tx.sof) begin
        frame_due = (starts.size() != 0) ? starts.pop_front() : -1;
        if (frame_due + 1 != cycle || (word_count != 0 && word_count != FrameWords)) begin
          fail($sformatf("word 0 expected at cycle %0d after %0d words", frame_due + 1, word_count
               ));
        end
        frames_seen++;
        word_count = 1;
      end else if (link_tx.valid) begin
        word_count++;
        if (word_count > FrameWords) fail("frame longer than ten words");
      end else begin
        if (word_count != 0 && word_count != FrameWords) begin
          fail($sformatf("frame of %0d words", word_count));
        end
        if (link_tx.data !== '0) fail("data not zero between frames");
        word_count = 0;
      end
    end
  end

  // SEQUENCE
  initial begin
    open_dump(DumpName);

    frames_seen = 0;
    frames_sent = 0;
    word_count = 0;
    cycle = 0;
    rst_n = 1'b0;
    frame_start = 1'b0;
    xing = '0;
    sort_overflow = '0;
    start_events = '0;
    late_events = '0;
    tower = '0;
    jet = '0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Back to back, with gaps, and a reset inside every tenth frame once its
    // word 0 has left
    for (int frame = 0; frame < Crossings; frame++) begin
      drive_frame(($urandom_range(9) == 0) ? $urandom_range(1, 12) : 0,
                  (frame % 10 == 9) ? $urandom_range(2, FrameWords - 1) : -1);
    end
    @(negedge clk);
    frame_start = 1'b0;
    repeat (15) @(negedge clk);

    $display("sums_framer: %0d frames seen of %0d sent, dumped to %s", frames_seen, frames_sent,
             DumpName);
    if (frames_seen != frames_sent || starts.size() != 0) fail("frames missing");
    end_test("sums_framer");
  end

endmodule
