// Latency buffer of the sent output frames, read on a level-1 accept.
module dtau_latency_buffer
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned SlotBits = $clog2(Cfg.ReadoutXings)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Only the lock flag and the release start are read. Valid and sof of
    // links 0 to 6 are only checked by an assertion.
    input  dtau_timing_status_t                    timing_i,
    input  dtau_rel_t                              rel_i,
    input  dtau_link_t          [ReadoutLinks-1:0] link_tx_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                [ReadoutLinks-1:0] replaced_i,   // link_tx_i did not leave the pins
    input  logic                                   read_i,
    input  logic                [    SlotBits-1:0] read_slot_i,
    output logic                                   row_valid_o,
    output logic                [             2:0] row_index_o,
    output dtau_readout_row_t                      row_o
);

  localparam int unsigned Xings = Cfg.ReadoutXings;
  localparam int unsigned RamWords = ReadoutRows * Xings;
  localparam int unsigned RamAddrBits = $clog2(RamWords);
  localparam int unsigned RowBits = 3;
  localparam logic [RowBits-1:0] LastRow = RowBits'(ReadoutRows - 1);
  localparam logic [SlotBits-1:0] LastSlot = SlotBits'(Xings - 1);
  localparam int unsigned WordIndexBits = 4;
  localparam logic [WordIndexBits-1:0] NoFrame = WordIndexBits'(FrameWords);
  localparam logic [WordIndexBits-1:0] LastPairWord = WordIndexBits'(ReadoutWords - 2);
  localparam int unsigned PhaseBits = 4;
  localparam logic [PhaseBits-1:0] LastPhase = PhaseBits'(CyclesPerBx - 1);
  localparam logic [PhaseBits-1:0] ReadPhase = 4'd3;  // nine cycles after a link 7 frame start
  localparam int unsigned GroupSteps = 2 * ReadoutRows - 2;  // g to g + 7
  localparam int unsigned PendingDepth = 8;  // six releases wait at most
  localparam int unsigned PendingBits = $clog2(PendingDepth);

  // Delay of link k that puts its word w beside word w of link 7
  function automatic int unsigned skew(int unsigned link);
    if (link < SumsLink) return ReadoutSkewLinks;
    if (link == SumsLink) return ReadoutSkewSums;
    return 0;
  endfunction

  function automatic logic [RamAddrBits-1:0] address(logic [RowBits-1:0] row,
                                                     logic [SlotBits-1:0] slot);
    return RamAddrBits'(row) * RamAddrBits'(Xings) + RamAddrBits'(slot);
  endfunction

  // ---------------------------------------------------------------------------
  // SKEW REGISTERS
  // ---------------------------------------------------------------------------

  logic [ReadoutLinks-1:0][WordBits-1:0] word;  // word w of every link in R + 54 + w
  logic [ReadoutLinks-1:0][WordBits-1:0] last_word_q;
  logic [ReadoutLinks-1:0]               replaced;  // beside word

  for (genvar link = 0; link < ReadoutLinks; link++) begin : gen_skew
    localparam int unsigned Delay = skew(link);

    if (Delay == 0) begin : gen_pins
      assign word[link]     = link_tx_i[link].data;
      assign replaced[link] = replaced_i[link];
    end else begin : gen_delay
      logic [Delay-1:0][WordBits-1:0] delay_q;
      logic [Delay-1:0]               replaced_q;

      always_ff @(posedge clk_i) begin
        delay_q[0] <= link_tx_i[link].data;
        for (int stage = 1; stage < Delay; stage++) begin
          delay_q[stage] <= delay_q[stage-1];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          replaced_q <= '0;
        end else begin
          replaced_q <= {replaced_q[Delay-2:0], replaced_i[link]};
        end
      end

      assign word[link]     = delay_q[Delay-1];
      assign replaced[link] = replaced_q[Delay-1];
    end
  end

  always_ff @(posedge clk_i) begin
    last_word_q <= word;
  end

  // ---------------------------------------------------------------------------
  // SLOTS OF RELEASED CROSSINGS
  // ---------------------------------------------------------------------------

  // Every release pushes its slot, and the link 7 frame of that crossing
  // pops it 54 cycles later. Crossings released before a relock still send
  // their frames, so the queue is never flushed.
  logic [    SlotBits-1:0]               release_slot_q;  // slot of the next release of this lock
  logic [PendingDepth-1:0][SlotBits-1:0] pending_q;
  logic [   PendingBits:0]               push_ptr_q;
  logic [   PendingBits:0]               pop_ptr_q;
  logic                                  pending_empty;
  logic                                  pending_full;
  logic                                  frame_start;
  logic [    SlotBits-1:0]               frame_slot;
  logic [    SlotBits-1:0]               frame_slot_q;

  assign frame_start = link_tx_i[DitauLink].valid && link_tx_i[DitauLink].sof;
  assign pending_empty = push_ptr_q == pop_ptr_q;
  assign pending_full = push_ptr_q == {!pop_ptr_q[PendingBits], pop_ptr_q[PendingBits-1:0]};
  assign frame_slot = frame_start ? pending_q[pop_ptr_q[PendingBits-1:0]] : frame_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_slot_q <= '0;
      pending_q <= '0;
      push_ptr_q <= '0;
      pop_ptr_q <= '0;
      frame_slot_q <= '0;
    end else begin
      if (!timing_i.locked) begin
        release_slot_q <= '0;
      end else if (rel_i.start) begin
        release_slot_q <= release_slot_q >= LastSlot ? '0 : release_slot_q + 1'b1;
      end
      if (rel_i.start) begin
        pending_q[push_ptr_q[PendingBits-1:0]] <= release_slot_q;
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (frame_start) begin
        pop_ptr_q <= pop_ptr_q + 1'b1;
        frame_slot_q <= frame_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT TEST BITS
  // ---------------------------------------------------------------------------

  // Each link's replaced flags are gathered from word 0 to word 7, and word
  // 8 joins them in the cycle that writes row 4, so the stored bits pass one
  // OR gate before the encoder.
  logic [ReadoutLinks-1:0] tested_q;  // words from word 0 to the one before
  logic [ReadoutLinks-1:0] test_bits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tested_q <= '0;
    end else begin
      tested_q <= frame_start ? replaced : tested_q | replaced;
    end
  end

  assign test_bits = tested_q | replaced;

  // ---------------------------------------------------------------------------
  // WRITE SLOTS
  // ---------------------------------------------------------------------------

  // Row p is written when link 7 sends word 2p + 1, and row 4 with word 8.
  // The write is decided one cycle ahead, so the RAM control leaves flops.
  // The decode of the next word is kept in flops as well, and a frame start
  // only forces row 0, so the pins pass one gate before the RAM controls.
  logic [WordIndexBits-1:0] word_q;  // index of the link 7 word on the pins, unless a frame starts
  logic [WordIndexBits-1:0] word_index;
  logic [WordIndexBits-1:0] word_after;
  logic                     write_word_q;  // word_q is a write word
  logic [      RowBits-1:0] write_word_row_q;
  logic                     write_next;
  logic [      RowBits-1:0] write_row_next;

  function automatic logic write_word(logic [WordIndexBits-1:0] index);
    return index == LastPairWord || (index < LastPairWord && !index[0]);
  endfunction

  function automatic logic [RowBits-1:0] write_word_row(logic [WordIndexBits-1:0] index);
    return index == LastPairWord ? LastRow : RowBits'(index >> 1);
  endfunction

  assign word_index = frame_start ? '0 : word_q;
  assign word_after = word_index >= WordIndexBits'(FrameWords - 1) ? NoFrame : word_index + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= NoFrame;
      write_word_q <= 1'b0;
      write_word_row_q <= '0;
    end else begin
      word_q <= word_after;
      write_word_q <= write_word(word_after);
      write_word_row_q <= write_word_row(word_after);
    end
  end

  assign write_next = frame_start || write_word_q;
  assign write_row_next = frame_start ? '0 : write_word_row_q;

  // ---------------------------------------------------------------------------
  // READ GROUPS
  // ---------------------------------------------------------------------------

  // The phase counter follows the release start and keeps counting when the
  // timeline stops, so the frames still in flight keep their phase. The lead
  // of the next phase is kept in flops, and a release start only selects the
  // lead of phase 0, so the start passes one gate before the group start.
  logic [PhaseBits-1:0] phase_q;  // phase of this cycle, unless a release starts
  logic [PhaseBits-1:0] phase;
  logic [PhaseBits-1:0] phase_after;
  logic [PhaseBits-1:0] lead_q;  // lead of phase_q
  logic                 lead_zero_q;
  logic [PhaseBits-1:0] read_lead;  // cycles from the request to the one before the group
  logic                 read_lead_zero;

  function automatic logic [PhaseBits-1:0] lead(logic [PhaseBits-1:0] at);
    return at < ReadPhase ? ReadPhase - 1'b1 - at : ReadPhase + LastPhase - at;
  endfunction

  assign phase = rel_i.start ? '0 : phase_q;
  assign phase_after = phase >= LastPhase ? '0 : phase + 1'b1;
  assign read_lead = rel_i.start ? lead('0) : lead_q;
  assign read_lead_zero = rel_i.start ? lead('0) == '0 : lead_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      lead_q <= lead('0);
      lead_zero_q <= lead('0) == '0;
    end else begin
      phase_q <= phase_after;
      lead_q <= lead(phase_after);
      lead_zero_q <= lead(phase_after) == '0;
    end
  end

  // The group start is counted down from the request, so a relock during
  // the wait cannot move it.
  logic                  wait_q;  // a group waits for its first read
  logic [ PhaseBits-1:0] wait_count_q;
  logic [  SlotBits-1:0] wait_slot_q;
  logic                  group_ahead;  // the group reads row 0 in the next cycle
  logic [  SlotBits-1:0] group_ahead_slot;
  logic [GroupSteps-1:0] step_q;  // bit s: cycle g + s
  logic [  SlotBits-1:0] group_slot_q;

  assign group_ahead = wait_q ? wait_count_q == '0 : read_i && read_lead_zero;
  assign group_ahead_slot = wait_q ? wait_slot_q : read_slot_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
      wait_count_q <= '0;
      wait_slot_q <= '0;
      step_q <= '0;
      group_slot_q <= '0;
    end else begin
      if (read_i && !read_lead_zero) begin
        wait_q <= 1'b1;
        wait_count_q <= read_lead - 1'b1;
        wait_slot_q <= read_slot_i;
      end else if (wait_q) begin
        wait_q <= wait_count_q != '0;
        wait_count_q <= wait_count_q - 1'b1;
      end
      step_q <= {step_q[GroupSteps-2:0], group_ahead};
      if (group_ahead) begin
        group_slot_q <= group_ahead_slot;
      end
    end
  end

  // Rows 0 to 4 in g, g + 1, g + 3, g + 5 and g + 7
  logic                read_next;
  logic [ RowBits-1:0] read_row_next;
  logic [SlotBits-1:0] read_slot_next;

  always_comb begin
    read_next = group_ahead;
    read_row_next = '0;
    read_slot_next = group_ahead ? group_ahead_slot : group_slot_q;
    for (int row = 1; row < ReadoutRows; row++) begin
      if (step_q[2*row-2]) begin
        read_next = 1'b1;
        read_row_next = RowBits'(row);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------

  logic                                ram_req_q;
  logic                                ram_write_q;
  logic              [RamAddrBits-1:0] ram_addr_q;
  logic              [    RowBits-1:0] ram_row_q;
  logic                                last_pair_q;  // row 4 is written
  logic              [RamAddrBits-1:0] write_addr;
  logic              [RamAddrBits-1:0] read_addr;
  dtau_readout_row_t                   write_row;
  dtau_readout_row_t                   ram_rdata;

  assign write_addr = address(write_row_next, frame_slot);
  assign read_addr  = address(read_row_next, read_slot_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q   <= 1'b0;
      ram_write_q <= 1'b0;
      ram_addr_q  <= '0;
      ram_row_q   <= '0;
      last_pair_q <= 1'b0;
    end else begin
      ram_req_q   <= write_next || read_next;
      ram_write_q <= write_next;
      ram_addr_q  <= write_next ? write_addr : read_addr;
      ram_row_q   <= write_next ? write_row_next : read_row_next;
      last_pair_q <= write_next && write_row_next == LastRow;
    end
  end

  // The encoders take the aligned words without a register, because a row is
  // written in the cycle of its odd word. On link 7 that word comes straight
  // from the pins. The code is linear, so each half is encoded on its own
  // and the halves are joined by XOR. The row 4 select then acts after the
  // encoders, and the pins only pass a 32-bit encoder.
  for (genvar link = 0; link < ReadoutLinks; link++) begin : gen_encode
    logic [PairCodeBits-1:0] high_code;  // word of the cycle as word 2p + 1
    logic [PairCodeBits-1:0] low_code;  // previous word as word 2p
    logic [PairCodeBits-1:0] last_code;  // word of the cycle as word 8

    dtau_secded_enc #(
        .Cfg     (Cfg),
        .DataBits(PairDataBits)
    ) u_high (
        .data_i({word[link], WordBits'(0)}),
        .code_o(high_code)
    );

    dtau_secded_enc #(
        .Cfg     (Cfg),
        .DataBits(PairDataBits)
    ) u_low (
        .data_i({WordBits'(0), last_word_q[link]}),
        .code_o(low_code)
    );

    logic [WordBits-1:0] last_high;  // zero, or the test bits on link 0

    assign last_high = link == 0 ? WordBits'(test_bits) : '0;

    dtau_secded_enc #(
        .Cfg     (Cfg),
        .DataBits(PairDataBits)
    ) u_last (
        .data_i({last_high, word[link]}),
        .code_o(last_code)
    );

    assign write_row[link*PairCodeBits+:PairCodeBits] = last_pair_q ? last_code
        : high_code ^ low_code;
  end

  dtau_ram_1p #(
      .Words(RamWords),
      .Width(ReadoutRowBits)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req_q),
      .we_i   (ram_write_q),
      .addr_i (ram_addr_q),
      .wdata_i(write_row),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // ROWS OUT
  // ---------------------------------------------------------------------------

  logic                            read_done_q;  // the RAM shows a read row
  logic              [RowBits-1:0] read_row_q;
  logic                            row_valid_q;
  logic              [RowBits-1:0] row_index_q;
  dtau_readout_row_t               row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= 1'b0;
      read_row_q  <= '0;
      row_valid_q <= 1'b0;
      row_index_q <= '0;
    end else begin
      read_done_q <= ram_req_q && !ram_write_q;
      read_row_q  <= ram_row_q;
      row_valid_q <= read_done_q;
      if (read_done_q) begin
        row_index_q <= read_row_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_done_q) begin
      row_q <= ram_rdata;
    end
  end

  assign row_valid_o = row_valid_q;
  assign row_index_o = row_index_q;
  assign row_o = row_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  a_read_meets_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_next && read_next));

  a_address_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req_q |-> 32'(ram_addr_q) < RamWords);

  a_one_group_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !wait_q);

  a_groups_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_ahead |-> step_q == '0);

  a_one_request_per_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |=> !read_i [* CyclesPerBx - 1]);

  a_lead_follows_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_lead == lead(
      phase
  ) && read_lead_zero == (read_lead == '0));

  a_write_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_next == write_word(
      word_index
  ) && (!write_next || write_row_next == write_word_row(
      word_index
  )));

  a_group_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> read_lead <= LastPhase);

  a_rows_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_o && row_index_o == '0 |=> row_valid_o && row_index_o == RowBits'(1)
      ##2 row_valid_o && row_index_o == RowBits'(2)
      ##2 row_valid_o && row_index_o == RowBits'(3)
      ##2 row_valid_o && row_index_o == RowBits'(4));

  a_row_one_after_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_o && row_index_o == RowBits'(1) |-> $past(
      row_valid_o && row_index_o == '0
  ));

  a_row_two_after_previous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    row_valid_o && row_index_o > RowBits'(1) |-> row_index_o <= LastRow
      && $past(
      row_valid_o, 2
  ) && $past(
      row_index_o, 2
  ) == row_index_o - 1'b1);

  a_frame_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start |-> !pending_empty);

  a_slot_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_i.start |-> !pending_full);

  // The row 4 write meets word 8, so words 0 to 8 are its last nine cycles.
  a_test_bit_set_word_8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_pair_q |-> (test_bits & replaced) == replaced);

  for (genvar back = 1; back < ReadoutWords; back++) begin : gen_test_bits_set
    a_test_bit_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni) last_pair_q |-> (test_bits & $past(
        replaced, back
    )) == $past(
        replaced, back
    ));
  end

  for (genvar link = 0; link < ReadoutLinks; link++) begin : gen_test_bits_clear
    a_test_bit_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !replaced[link] [* ReadoutWords] ##0 last_pair_q |-> !test_bits[link]);
  end

  for (genvar link = 0; link < DitauLink; link++) begin : gen_aligned
    a_frames_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) frame_start |-> $past(
        link_tx_i[link].valid && link_tx_i[link].sof, skew(link)
    ));
  end

  // verilator lint_on SYNCASYNCNET

endmodule
