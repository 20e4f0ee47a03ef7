// Readout derandomizer: payload RAM, fragment queue, occupancies and busy.
module dtau_derand
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Busy reads the lock only, and ENABLE and L1A_LAT belong to the L1A unit.
    input  dtau_timing_status_t               timing_i,
    input  dtau_readout_ctrl_t                ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              queue_i,         // c + 1
    input  dtau_frag_desc_t                   desc_i,
    input  logic                              data_i,
    input  logic                              row_valid_i,
    input  logic                [        2:0] row_index_i,
    input  dtau_readout_row_t                 row_i,
    input  logic                              marks_clear_i,
    output dtau_daq_t                         daq_tx_o,
    input  logic                              daq_ready_i,
    output logic                              busy_o,
    output logic                [OccBits-1:0] payload_occ_o,
    output logic                [OccBits-1:0] desc_occ_o,
    output logic                [OccBits-1:0] payload_high_o,
    output logic                [OccBits-1:0] desc_high_o,
    output logic                              ev_sent_o,
    output logic                              ev_sec_o,
    output logic                              ev_ded_o
);

  localparam int unsigned Slots = Cfg.DerandFragments;
  localparam int unsigned Descs = Cfg.DerandDescs;
  localparam int unsigned SlotBits = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned DescBits = (Descs > 1) ? $clog2(Descs) : 1;
  localparam int unsigned RamWords = ReadoutRows * Slots;
  localparam int unsigned RamAddrBits = $clog2(RamWords);
  localparam int unsigned RowBits = $clog2(ReadoutRows);
  localparam logic [RowBits-1:0] LastRow = RowBits'(ReadoutRows - 1);
  localparam logic [SlotBits-1:0] LastSlot = SlotBits'(Slots - 1);
  localparam logic [DescBits-1:0] LastDesc = DescBits'(Descs - 1);
  localparam logic [OccBits-1:0] SlotLimit = OccBits'(Slots);
  localparam logic [OccBits-1:0] DescLimit = OccBits'(Descs);
  localparam logic [OccBits-1:0] HoldLimit = OccBits'(Descs - Cfg.BusyReaction);

  // A queued pulse of cycle c + 1 is on tap i in cycle c + 2 + i, and its
  // counter moves one cycle later. Word 0 may then be loaded in c + 23 to
  // be on the port in c + F. The rows may be read from c + 19. Rows arrive
  // one per cycle and all by c + 20, so row p is written by c + 17 + p and
  // is always read later than that.
  localparam int unsigned HeadTap = ReadoutLatency - 4;
  localparam int unsigned FetchTap = HeadTap - 4;

  // QUEUE AGE
  logic [ HeadTap:0] queued_line_q;
  logic [FetchTap:0] data_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_line_q <= '0;
      data_line_q   <= '0;
    end else begin
      queued_line_q <= {queued_line_q[HeadTap-1:0], queue_i};
      data_line_q   <= {data_line_q[FetchTap-1:0], queue_i && data_i};
    end
  end

  // DESCRIPTOR FIFO
  typedef struct packed {
    dtau_frag_desc_t desc;
    logic            data;
  } entry_t;

  entry_t                fifo_q                                        [Descs];
  logic   [DescBits-1:0] write_ptr_q;
  logic   [DescBits-1:0] read_ptr_q;
  logic   [  DescBits:0] fifo_used_q;
  logic   [ OccBits-1:0] head_ripe_q;  // queued entries that may start
  logic                  head_valid;
  logic                  head_take;
  entry_t                head;

  always_ff @(posedge clk_i) begin
    if (queue_i) begin
      fifo_q[write_ptr_q] <= '{desc: desc_i, data: data_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fifo_used_q <= '0;
      head_ripe_q <= '0;
    end else begin
      if (queue_i) begin
        write_ptr_q <= (write_ptr_q == LastDesc) ? '0 : write_ptr_q + DescBits'(1);
      end
      if (head_take) begin
        read_ptr_q <= (read_ptr_q == LastDesc) ? '0 : read_ptr_q + DescBits'(1);
      end
      fifo_used_q <= fifo_used_q + (DescBits + 1)'(queue_i) - (DescBits + 1)'(head_take);
      head_ripe_q <= head_ripe_q + OccBits'(queued_line_q[HeadTap]) - OccBits'(head_take);
    end
  end

  assign head_valid = head_ripe_q != '0;
  assign head = fifo_q[read_ptr_q];

  // ROW INPUT
  // The row is written one cycle after it arrives, so the free cycles of
  // the RAM port are known from a flop.
  logic row_write_q;
  logic [RowBits-1:0] row_index_q;
  dtau_readout_row_t row_q;
  logic [SlotBits-1:0] fill_slot_q;  // slot of the oldest data fragment with rows to come
  logic [RamAddrBits-1:0] write_addr;

  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      row_q <= row_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_write_q <= 1'b0;
      row_index_q <= '0;
      fill_slot_q <= '0;
    end else begin
      row_write_q <= row_valid_i;
      if (row_valid_i) begin
        row_index_q <= RowBits'(row_index_i);
      end
      if (row_write_q && (row_index_q == LastRow)) begin
        fill_slot_q <= (fill_slot_q == LastSlot) ? '0 : fill_slot_q + SlotBits'(1);
      end
    end
  end

  assign write_addr = RamAddrBits'(row_index_q) * RamAddrBits'(Slots) + RamAddrBits'(fill_slot_q);

  // ROW READS
  logic [     SlotBits:0] fetch_ripe_q;  // data fragments whose rows may be read
  logic [   SlotBits-1:0] read_slot_q;
  logic                   fetch_done;
  logic                   read;
  logic [    RowBits-1:0] read_row;
  logic [RamAddrBits-1:0] read_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_ripe_q <= '0;
      read_slot_q  <= '0;
    end else begin
      fetch_ripe_q <= fetch_ripe_q + (SlotBits + 1)'(data_line_q[FetchTap])
          - (SlotBits + 1)'(fetch_done);
      if (fetch_done) begin
        read_slot_q <= (read_slot_q == LastSlot) ? '0 : read_slot_q + SlotBits'(1);
      end
    end
  end

  assign read_addr = RamAddrBits'(read_row) * RamAddrBits'(Slots) + RamAddrBits'(read_slot_q);

  // PAYLOAD RAM
  dtau_readout_row_t read_data;

  dtau_ram_1p #(
      .Words(RamWords),
      .Width(ReadoutRowBits)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (row_write_q || read),
      .we_i   (row_write_q),
      .addr_i (row_write_q ? write_addr : read_addr),
      .wdata_i(row_q),
      .rdata_o(read_data)
  );

  // SENDER
  logic sent;
  logic sent_data;

  dtau_frag_sender #(
      .Cfg(Cfg)
  ) u_sender (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (head_valid),
      .head_i       (head.desc),
      .head_data_i  (head.data),
      .head_take_o  (head_take),
      .fetch_valid_i(fetch_ripe_q != '0),
      .fetch_done_o (fetch_done),
      .read_o       (read),
      .read_row_o   (read_row),
      .read_free_i  (!row_write_q),
      .read_data_i  (read_data),
      .daq_tx_o     (daq_tx_o),
      .daq_ready_i  (daq_ready_i),
      .sent_o       (sent),
      .sent_data_o  (sent_data),
      .ev_sec_o     (ev_sec_o),
      .ev_ded_o     (ev_ded_o)
  );

  // The sent event leaves a flop so that daq_ready_i has no path straight
  // through the unit. The fragments-sent count moves on the edge after.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_sent_o <= 1'b0;
    end else begin
      ev_sent_o <= sent;
    end
  end

  // OCCUPANCIES AND MARKS
  // The next occupancies and marks are formed for both outcomes of the port
  // handshake, and daq_ready_i only picks one. The input has half the cycle
  // and missed it through the counters and the mark comparisons.
  logic last_word;  // the port holds the CRC word of a fragment

  assign last_word = daq_tx_o.valid && daq_tx_o.eof;

  typedef struct packed {
    logic [OccBits-1:0] payload;
    logic [OccBits-1:0] desc;
    logic [OccBits-1:0] payload_high;
    logic [OccBits-1:0] desc_high;
  } occupancy_t;

  occupancy_t outcome[2];  // [1] with the handshake, [0] without

  for (genvar ready = 0; ready < 2; ready++) begin : gen_outcome
    logic               leaves;
    logic [OccBits-1:0] payload_next;
    logic [OccBits-1:0] desc_next;

    assign leaves = (ready != 0) && last_word;
    assign payload_next = payload_occ_o + OccBits'(queue_i && data_i) - OccBits'(leaves && sent_data);
    assign desc_next = desc_occ_o + OccBits'(queue_i) - OccBits'(leaves);

    always_comb begin
      outcome[ready] = '{
          payload: payload_next,
          desc: desc_next,
          payload_high: payload_high_o,
          desc_high: desc_high_o
      };
      if (marks_clear_i || (payload_next > payload_high_o)) begin
        outcome[ready].payload_high = payload_next;
      end
      if (marks_clear_i || (desc_next > desc_high_o)) begin
        outcome[ready].desc_high = desc_next;
      end
    end
  end

  occupancy_t selected;

  assign selected = daq_ready_i ? outcome[1] : outcome[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_occ_o  <= '0;
      desc_occ_o     <= '0;
      payload_high_o <= '0;
      desc_high_o    <= '0;
    end else begin
      payload_occ_o  <= selected.payload;
      desc_occ_o     <= selected.desc;
      payload_high_o <= selected.payload_high;
      desc_high_o    <= selected.desc_high;
    end
  end

  // BUSY
  logic hold_q;
  logic hold_set;
  logic hold_clear;
  logic hold_next;

  assign hold_set   = (payload_occ_o >= ctrl_i.busy_on) || (desc_occ_o >= HoldLimit);
  assign hold_clear = (payload_occ_o < ctrl_i.busy_off) && (desc_occ_o < HoldLimit);
  assign hold_next  = hold_set || (hold_q && !hold_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      busy_o <= 1'b1;
    end else begin
      hold_q <= hold_next;
      busy_o <= !timing_i.locked || hold_next;
    end
  end

  // ASSERTIONS
  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  a_payload_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (payload_occ_o <= SlotLimit) && (payload_occ_o <= desc_occ_o));

  a_desc_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_occ_o <= DescLimit);

  a_queue_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_i |-> (desc_occ_o < DescLimit) && (32'(fifo_used_q) < Descs)
      && (!data_i || (payload_occ_o < SlotLimit)));

  a_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_take |-> head_valid && (fifo_used_q != '0));

  a_ripe_in_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(head_ripe_q) <= 32'(fifo_used_q)) && (32'(fifo_used_q) <= 32'(desc_occ_o)));

  a_fetch_ripe_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fetch_ripe_q) <= 32'(payload_occ_o));

  a_sent_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent == (last_word && daq_ready_i));

  a_sent_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent |-> (desc_occ_o != '0) && (!sent_data || (payload_occ_o != '0)));

  a_read_not_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read && row_write_q));

  a_row_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i |-> 32'(row_index_i) < ReadoutRows);

  a_marks_above :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (payload_high_o >= payload_occ_o) && (desc_high_o >= desc_occ_o));

  a_busy_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !timing_i.locked |=> busy_o);

  // Busy follows H while locked, whatever ENABLE says.
  a_busy_follows_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timing_i.locked |=> busy_o == hold_q);
  // verilator lint_on SYNCASYNCNET

endmodule
