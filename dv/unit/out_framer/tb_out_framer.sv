module tb_out_framer;

  import dtau_pkg::*;
  import dtau_cand_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned Pairs = Cfg.NumOut / 2;
  localparam int unsigned PairBits = $clog2(Pairs);
  localparam int unsigned Crossings = 200;

  // DUT
  logic                                  clk;
  logic                                  rst_n;
  logic                                  frame_start;
  dtau_xing_t                            xing;
  logic             [         4:0]       sort_overflow;
  dtau_lut_events_t                      start_events;
  dtau_lut_events_t                      late_events;
  logic                                  cand_valid;
  logic             [PairBits-1:0]       cand_index;
  logic             [         1:0][31:0] cand_word;
  dtau_link_t                            link_tx       [2];
  dtau_link_t                            eg_link_tx    [2];
  dtau_link_t                            jet_link_tx   [2];
  dtau_link_t                            link_next     [2];
  dtau_link_t                            eg_link_next  [2];
  dtau_link_t                            jet_link_next [2];

  dtau_out_framer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .frame_start_i  (frame_start),
      .xing_i         (xing),
      .sort_overflow_i(sort_overflow),
      .start_events_i (start_events),
      .late_events_i  (late_events),
      .cand_valid_i   (cand_valid),
      .cand_index_i   (cand_index),
      .cand_word_i    (cand_word),
      .tx_next_o      (link_next)
  );

  // The e/gamma and jet kinds on the same inputs
  dtau_out_framer #(
      .Cfg (Cfg),
      .Kind(KindEg)
  ) u_eg_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .frame_start_i  (frame_start),
      .xing_i         (xing),
      .sort_overflow_i(sort_overflow),
      .start_events_i (start_events),
      .late_events_i  (late_events),
      .cand_valid_i   (cand_valid),
      .cand_index_i   (cand_index),
      .cand_word_i    (cand_word),
      .tx_next_o      (eg_link_next)
  );

  dtau_out_framer #(
      .Cfg (Cfg),
      .Kind(KindJet)
  ) u_jet_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .frame_start_i  (frame_start),
      .xing_i         (xing),
      .sort_overflow_i(sort_overflow),
      .start_events_i (start_events),
      .late_events_i  (late_events),
      .cand_valid_i   (cand_valid),
      .cand_index_i   (cand_index),
      .cand_word_i    (cand_word),
      .tx_next_o      (jet_link_next)
  );

  // The framers hand out their next words, so the bench registers them as
  // the output stage does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < 2; link++) begin
        link_tx[link]     <= '0;
        eg_link_tx[link]  <= '0;
        jet_link_tx[link] <= '0;
      end
    end else begin
      for (int link = 0; link < 2; link++) begin
        link_tx[link]     <= link_next[link];
        eg_link_tx[link]  <= eg_link_next[link];
        jet_link_tx[link] <= jet_link_next[link];
      end
    end
  end

  // CLOCK, DUMP AND COUNTERS
  int cycle;
  int starts[$];
  int frames_seen;

  `include "unit_dump.svh"

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // STIMULUS
  function automatic logic [31:0] random_word();
    logic [31:0] word;
    word = $urandom;
    case ($urandom_range(
        3
    ))
      0: word = '0;
      1: word[4:0] = '0;
      default: ;
    endcase
    return word;
  endfunction

  task automatic drive_frame(input int gap);
    dtau_xing_t                   info;
    logic             [4:0]       overflow;
    dtau_lut_events_t             early;
    dtau_lut_events_t             late;
    logic             [1:0][31:0] words    [Pairs];

    info         = '0;
    info.tag.bx  = BxBits'($urandom);
    info.tag.bc0 = ($urandom_range(7) == 0);
    if (info.tag.bc0) info.tag.bx = '0;
    info.tag.orbit        = $urandom;
    info.tag.bank         = 1'($urandom);
    info.tag.lut_ready    = 1'($urandom);
    info.tag.playback     = 1'($urandom);
    info.tag.region_id    = RegionIdBits'($urandom);
    info.tag.exch_mask    = NumExchLanes'($urandom);
    info.ntt              = NttBits'($urandom);
    info.ntt_comp         = CompNttBits'($urandom);
    info.seeds            = SeedCountBits'($urandom);
    info.presort_overflow = ($urandom_range(1) == 1) ? SeedCountBits'($urandom) : '0;
    info.unmerged         = SeedCountBits'($urandom);
    case ($urandom_range(
        3
    ))
      0: info.link_valid = '1;
      1: info.link_valid = '0;
      default: info.link_valid = {4'($urandom), 32'($urandom)};
    endcase
    overflow = ($urandom_range(1) == 1) ? 5'($urandom) : '0;
    early    = 6'($urandom);
    late     = 6'($urandom);
    foreach (words[pair]) words[pair] = {random_word(), random_word()};

    $fdisplay(dump, "X %0d %0d %0d %0d %h %0d %0d %0d %0d %0d %0d %h %h %0d %0d", info.tag.bx,
              info.tag.bc0, info.tag.bank, info.tag.lut_ready, info.link_valid, info.seeds,
              info.presort_overflow, overflow, info.ntt, info.ntt_comp, info.unmerged, early, late,
              info.tag.region_id, info.tag.playback);
    foreach (words[pair]) begin
      $fdisplay(dump, "C %0d %h %h", pair, words[pair][0], words[pair][1]);
    end

    // Word 0 is formed in the start cycle, candidate pair k before word 2 + k
    // and the late events before the summary word, as in the candidate path.
    for (int step = 0; step < 10 + gap; step++) begin
      @(negedge clk);
      frame_start   = (step == 0);
      xing          = (step == 0) ? info : dtau_xing_t'({$urandom, $urandom, $urandom, $urandom});
      sort_overflow = (step == 0) ? overflow : 5'($urandom);
      start_events  = (step == 0) ? early : 6'($urandom);
      late_events   = (step == 8) ? late : 6'($urandom);
      cand_valid    = (step >= 1) && (step < 1 + Pairs);
      cand_index    = cand_valid ? PairBits'(step - 1) : PairBits'($urandom);
      cand_word     = cand_valid ? words[step-1] : {$urandom, $urandom};
      if (step == 0) starts.push_back(cycle);
    end
  endtask

  // OUTPUT MONITOR
  // Word 0 must leave the cycle after the start, and valid must stay high
  // for exactly the ten words of each frame.
  int word_count;
  int frame_due;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int link = 0; link < 2; link++) begin
        if (link_tx[link].valid) begin
          $fdisplay(dump, "O %0d %0d %h", link, link_tx[link].sof, link_tx[link].data);
        end
        if (eg_link_tx[link].valid) begin
          $fdisplay(dump, "O %0d %0d %h", link + 2, eg_link_tx[link].sof, eg_link_tx[link].data);
        end
        if (jet_link_tx[link].valid) begin
          $fdisplay(dump, "O %0d %0d %h", link + 4, jet_link_tx[link].sof, jet_link_tx[link].data);
        end
      end
      if (link_tx[0].valid !== link_tx[1].valid || link_tx[0].sof !== link_tx[1].sof ||
          eg_link_tx[0].valid !== link_tx[0].valid || eg_link_tx[0].sof !== link_tx[0].sof ||
          eg_link_tx[1].valid !== link_tx[0].valid || eg_link_tx[1].sof !== link_tx[0].sof ||
          jet_link_tx[0].valid !== link_tx[0].valid || jet_link_tx[0].sof !== link_tx[0].sof ||
          jet_link_tx[1].valid !== link_tx[0].valid || jet_link_tx[1].sof !== link_tx[0].sof) begin
        fail("links out of step");
      end
      if (link_tx[0].sof) begin
        frame_due = (starts.size() != 0) ? starts.pop_front() : -1;
        if (frame_due + 1 != cycle || (word_count != 0 && word_count != FrameWords)) begin
          fail($sformatf("word 0 expected at cycle %0d after %0d words", frame_due + 1, word_count
               ));
        end
        frames_seen++;
        word_count = 1;
      end else if (link_tx[0].valid) begin
        word_count++;
        if (word_count > FrameWords) begin
          fail("frame longer than ten words");
        end
      end else begin
        if (word_count != 0 && word_count != FrameWords) begin
          fail($sformatf("frame of %0d words", word_count));
        end
        word_count = 0;
      end
    end
  end

  // SEQUENCE
  initial begin
    string path;
    if (!$value$plusargs("dump=%s", path)) path = "frames.txt";
    open_dump(path);

    frames_seen = 0;
    word_count = 0;
    cycle = 0;
    rst_n = 1'b0;
    frame_start = 1'b0;
    xing = '0;
    sort_overflow = '0;
    start_events = '0;
    late_events = '0;
    cand_valid = 1'b0;
    cand_index = '0;
    cand_word = '0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    for (int frame = 0; frame < Crossings; frame++) begin
      drive_frame(($urandom_range(9) == 0) ? $urandom_range(1, 12) : 0);
    end
    @(negedge clk);
    frame_start = 1'b0;
    cand_valid  = 1'b0;
    repeat (15) @(negedge clk);

    $display("out_framer: %0d frames seen, dumped to %s", frames_seen, path);
    if (frames_seen != Crossings || starts.size() != 0) fail("frames missing");
    end_test("out_framer");
  end

endmodule
