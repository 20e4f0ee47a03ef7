// Readout fragment words on the DAQ port, with pair decode and CRC-32.
module dtau_frag_sender
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned RowBits = $clog2(ReadoutRows)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            head_valid_i,   // head of the queue may start
    input  dtau_frag_desc_t                 head_i,
    input  logic                            head_data_i,
    output logic                            head_take_o,    // word 0 of the head loaded
    input  logic                            fetch_valid_i,  // rows of a data fragment may be read
    output logic                            fetch_done_o,   // its last row read
    output logic                            read_o,         // payload RAM read in this cycle
    output logic              [RowBits-1:0] read_row_o,
    input  logic                            read_free_i,    // no row write in this cycle
    input  dtau_readout_row_t               read_data_i,    // one cycle after read_o
    output dtau_daq_t                       daq_tx_o,
    input  logic                            daq_ready_i,
    output logic                            sent_o,         // last word handshake
    output logic                            sent_data_o,    // that fragment carried data
    output logic                            ev_sec_o,
    output logic                            ev_ded_o
);

  localparam int unsigned LinkBits = $clog2(ReadoutLinks);
  localparam logic [RowBits-1:0] LastRow = RowBits'(ReadoutRows - 1);
  localparam logic [LinkBits-1:0] LastLink = LinkBits'(ReadoutLinks - 1);
  localparam logic [FragmentCountBits-1:0] DataCount = FragmentCountBits'(FragmentWords);
  localparam logic [FragmentCountBits-1:0] HeaderCount = FragmentCountBits'(HeaderOnlyWords);
  localparam logic [WordBits-1:0] CrcInit = '1;
  localparam int unsigned RowRegs = 2;
  localparam int unsigned SofCopies = 4;
  localparam int unsigned CopyBits = WordBits / SofCopies;
  localparam int unsigned TestBits = ReadoutLinks;
  localparam int unsigned TestBitsLsb = WordBits;  // in the pair of word 8 of link 0

  // ROW FETCH
  // A read starts only when a row register is free for it, counting a read
  // still in flight, so the row always has a place one cycle later.
  logic [RowBits-1:0] fetch_row_q;
  logic               inflight_q;  // read_data_i holds a row in this cycle
  logic [RowRegs-1:0] row_valid_q;
  logic               room;

  assign room = (row_valid_q == '0) || (!(&row_valid_q) && !inflight_q);
  assign read_o = fetch_valid_i && room && read_free_i;
  assign read_row_o = fetch_row_q;
  assign fetch_done_o = read_o && (fetch_row_q == LastRow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_row_q <= '0;
      inflight_q  <= 1'b0;
    end else begin
      inflight_q <= read_o;
      if (read_o) begin
        fetch_row_q <= (fetch_row_q == LastRow) ? '0 : fetch_row_q + RowBits'(1);
      end
    end
  end

  // ROW REGISTERS
  // Two rows in turn: the one being decoded and the next, which is read
  // while the first is still being sent.
  dtau_readout_row_t [RowRegs-1:0] row_q;
  logic                            fill_q;  // register of the next row read
  logic                            head_row_q;  // register the pair stage decodes
  logic                            row_done;

  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      row_q[fill_q] <= read_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      fill_q      <= 1'b0;
      head_row_q  <= 1'b0;
    end else begin
      for (int i = 0; i < RowRegs; i++) begin
        if (inflight_q && (fill_q == 1'(i))) begin
          row_valid_q[i] <= 1'b1;
        end else if (row_done && (head_row_q == 1'(i))) begin
          row_valid_q[i] <= 1'b0;
        end
      end
      if (inflight_q) begin
        fill_q <= !fill_q;
      end
      if (row_done) begin
        head_row_q <= !head_row_q;
      end
    end
  end

  // PAIR DECODE
  // One pair is decoded ahead of the port. Its error flags go to the
  // fragment only when its last word is loaded, because the pair stage may
  // already hold row 0 of the next fragment while the trailer is pending.
  logic [    LinkBits-1:0] pair_link_q;
  logic [     RowBits-1:0] pair_row_q;
  logic [PairCodeBits-1:0] pair_code;
  logic [PairDataBits-1:0] pair_data;
  logic                    pair_sec;
  logic                    pair_ded;
  logic                    pair_load;
  logic                    pair_take;  // last word of the pair loaded into the port
  logic                    pair_valid_q;
  logic [PairDataBits-1:0] pair_q;
  logic                    pair_sec_q;
  logic                    pair_ded_q;
  logic                    pair_single_q;  // row 4, one word per pair
  logic                    pair_last_q;  // last pair of the fragment
  logic [    TestBits-1:0] pair_test_q;  // output test bits, pair of word 8 of link 0

  assign pair_code = row_q[head_row_q][pair_link_q*PairCodeBits+:PairCodeBits];

  // The corrected code is not written back.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PairCodeBits-1:0] pair_fixed;
  /* verilator lint_on UNUSEDSIGNAL */

  dtau_secded_dec #(
      .Cfg     (Cfg),
      .DataBits(PairDataBits)
  ) u_dec (
      .code_i(pair_code),
      .code_o(pair_fixed),
      .data_o(pair_data),
      .sec_o (pair_sec),
      .ded_o (pair_ded)
  );

  assign pair_load = row_valid_q[head_row_q] && (!pair_valid_q || pair_take);
  assign row_done  = pair_load && (pair_link_q == LastLink);

  always_ff @(posedge clk_i) begin
    if (pair_load) begin
      pair_q <= pair_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_test_q <= '0;
    end else if (pair_load) begin
      pair_test_q <= (pair_row_q == LastRow && pair_link_q == '0)
          ? pair_data[TestBitsLsb+:TestBits] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_link_q   <= '0;
      pair_row_q    <= '0;
      pair_valid_q  <= 1'b0;
      pair_sec_q    <= 1'b0;
      pair_ded_q    <= 1'b0;
      pair_single_q <= 1'b0;
      pair_last_q   <= 1'b0;
    end else if (pair_load) begin
      pair_link_q   <= (pair_link_q == LastLink) ? '0 : pair_link_q + LinkBits'(1);
      pair_valid_q  <= 1'b1;
      pair_sec_q    <= pair_sec;
      pair_ded_q    <= pair_ded;
      pair_single_q <= pair_row_q == LastRow;
      pair_last_q   <= (pair_row_q == LastRow) && (pair_link_q == LastLink);
      if (pair_link_q == LastLink) begin
        pair_row_q <= (pair_row_q == LastRow) ? '0 : pair_row_q + RowBits'(1);
      end
    end else if (pair_take) begin
      pair_valid_q <= 1'b0;
    end
  end

  // WORD SEQUENCE
  typedef enum logic [2:0] {
    SeqHeader,
    SeqEvent,
    SeqOrbit,
    SeqData,
    SeqTrailer,
    SeqCrc
  } seq_e;

  seq_e                         seq_q;
  seq_e                         seq_next;
  logic                         half_q;  // next data word is the upper half of its pair
  logic      [EventNumBits-1:0] event_q;
  logic      [   OrbitBits-1:0] orbit_q;
  logic                         frag_data_q;
  logic                         sec_seen_q;
  logic                         ded_seen_q;
  logic      [    TestBits-1:0] test_seen_q;
  logic      [    WordBits-1:0] trailer;
  logic      [    WordBits-1:0] crc_q;
  logic      [    WordBits-1:0] crc_next;
  logic      [    WordBits-1:0] crc_seed;
  logic                         advance;  // the sequence moves on
  logic                         port_load;  // the port register takes a word
  logic                         handshake;
  logic                         start;
  logic                         pair_word;
  dtau_daq_t                    word;
  dtau_daq_t                    skid_q;
  logic                         skid_valid_q;

  // The sequence advances on the skid flag alone, so daq_ready_i reaches
  // only the port and skid enables and the handshake, never the queue or
  // the pair stage.
  assign advance     = !skid_valid_q;
  assign port_load   = !daq_tx_o.valid || daq_ready_i;
  assign handshake   = daq_tx_o.valid && daq_ready_i;
  assign start       = advance && (seq_q == SeqHeader) && head_valid_i;
  assign pair_word   = (seq_q == SeqData) && pair_valid_q;
  assign pair_take   = advance && pair_word && (half_q || pair_single_q);

  assign head_take_o = start;

  // The CRC seed is all ones, so the header ORs into the register. The OR
  // reads kept copies of the port sof, each feeding eight bits, because the
  // sof flop alone drove 33 loads in front of the XOR tree.
  (* keep *) logic [SofCopies-1:0] sof_copy_q;

  for (genvar copy = 0; copy < SofCopies; copy++) begin : gen_crc_sof
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sof_copy_q[copy] <= 1'b0;
      end else if (port_load) begin
        sof_copy_q[copy] <= skid_valid_q ? skid_q.sof : word.sof;
      end
    end

    assign crc_seed[copy*CopyBits+:CopyBits] = crc_q[copy*CopyBits+:CopyBits]
        | {CopyBits{sof_copy_q[copy]}};
  end

  dtau_crc32 #(
      .Cfg(Cfg)
  ) u_crc (
      .crc_i (crc_seed),
      .data_i(daq_tx_o.data),
      .crc_o (crc_next)
  );

  assign trailer = {
    test_seen_q,
    (WordBits - TestBits - FragmentCountBits - 2)'(0),
    ded_seen_q,
    sec_seen_q,
    frag_data_q ? DataCount : HeaderCount
  };

  // Next word
  always_comb begin
    word     = '0;
    seq_next = seq_q;
    unique case (seq_q)
      SeqHeader: begin
        // Gated so that no unwritten queue entry reaches the pins
        if (head_valid_i) begin
          word.data  = {FragmentMarker, 2'b00, head_i.region_id, head_i.flags, head_i.bx};
          word.valid = 1'b1;
          word.sof   = 1'b1;
          seq_next   = SeqEvent;
        end
      end
      SeqEvent: begin
        word.data  = WordBits'(event_q);
        word.valid = 1'b1;
        seq_next   = SeqOrbit;
      end
      SeqOrbit: begin
        word.data  = orbit_q;
        word.valid = 1'b1;
        seq_next   = frag_data_q ? SeqData : SeqTrailer;
      end
      SeqData: begin
        word.data  = half_q ? pair_q[PairDataBits-1:WordBits] : pair_q[WordBits-1:0];
        word.valid = pair_valid_q;
        if (pair_take && pair_last_q) seq_next = SeqTrailer;
      end
      SeqTrailer: begin
        word.data  = trailer;
        word.valid = 1'b1;
        seq_next   = SeqCrc;
      end
      SeqCrc: begin
        word.data  = ~crc_next;
        word.valid = 1'b1;
        word.eof   = 1'b1;
        seq_next   = SeqHeader;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q  <= SeqHeader;
      half_q <= 1'b0;
    end else if (advance) begin
      seq_q <= seq_next;
      if (pair_word) begin
        half_q <= !pair_take;
      end
    end
  end

  // SKID AND PORT
  // A word that finds the port stalled waits in the skid register, with its
  // pair's error events. The port keeps the data bit of its own fragment,
  // because the sequence may start the next fragment before this one's last
  // handshake.
  logic word_sec;
  logic word_ded;
  logic skid_sec_q;
  logic skid_ded_q;
  logic port_data_q;  // the port word belongs to a data fragment

  assign word_sec = pair_take && pair_sec_q;
  assign word_ded = pair_take && pair_ded_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      skid_q     <= word;
      skid_sec_q <= word_sec;
      skid_ded_q <= word_ded;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= !port_load && (skid_valid_q || word.valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      daq_tx_o    <= '0;
      port_data_q <= 1'b0;
    end else if (port_load) begin
      daq_tx_o    <= skid_valid_q ? skid_q : word;
      port_data_q <= frag_data_q;
    end
  end

  // Descriptor data is not reset, it is loaded with every word 0.
  always_ff @(posedge clk_i) begin
    if (start) begin
      event_q <= head_i.event_num;
      orbit_q <= head_i.orbit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frag_data_q <= 1'b0;
      sec_seen_q  <= 1'b0;
      ded_seen_q  <= 1'b0;
      test_seen_q <= '0;
    end else if (start) begin
      frag_data_q <= head_data_i;
      sec_seen_q  <= 1'b0;
      ded_seen_q  <= 1'b0;
      test_seen_q <= '0;
    end else if (pair_take) begin
      sec_seen_q  <= sec_seen_q || pair_sec_q;
      ded_seen_q  <= ded_seen_q || pair_ded_q;
      test_seen_q <= test_seen_q | pair_test_q;
    end
  end

  // CRC over every word before the CRC word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (handshake && !daq_tx_o.eof) begin
      crc_q <= crc_next;
    end
  end

  // EVENTS
  assign sent_o      = handshake && daq_tx_o.eof;
  assign sent_data_o = port_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_sec_o <= 1'b0;
      ev_ded_o <= 1'b0;
    end else begin
      ev_sec_o <= port_load && (skid_valid_q ? skid_sec_q : word_sec);
      ev_ded_o <= port_load && (skid_valid_q ? skid_ded_q : word_ded);
    end
  end

  // ASSERTIONS
  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  a_port_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      daq_tx_o.valid && !daq_ready_i |=> daq_tx_o.valid && $stable(
      {daq_tx_o.data, daq_tx_o.sof, daq_tx_o.eof}
  ));

  a_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      daq_tx_o.valid && !daq_tx_o.eof |=> daq_tx_o.valid);

  a_sof_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |=> skid_valid_q ? skid_q.sof : (daq_tx_o.valid && daq_tx_o.sof && !daq_tx_o.eof));

  a_eof_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      daq_tx_o.eof && !skid_valid_q |-> seq_q == SeqHeader);

  a_skid_behind_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_valid_q |-> daq_tx_o.valid && skid_q.valid);

  a_sof_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sof_copy_q == {SofCopies{daq_tx_o.sof}});

  a_pair_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && (seq_q == SeqData) |-> pair_valid_q);

  a_last_pair_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_last_q |-> pair_single_q);

  a_data_fragment_ends_on_last_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_take && pair_last_q |-> frag_data_q && (seq_q == SeqData));

  a_read_only_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_o |-> read_free_i && fetch_valid_i);

  a_row_lands_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q |-> !row_valid_q[fill_q]);

  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ev_sec_o && ev_ded_o));

  a_head_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !$isunknown(
      {head_i, head_data_i}
  ));
  // verilator lint_on SYNCASYNCNET

endmodule
