// Readout control, status, event and count registers of the register block.
module dtau_csr_readout
  import dtau_pkg::*;
  import dtau_csr_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned RegBits = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic write_i,  // write with full strobes to one of the seven registers
    input logic [2:0] write_word_i,  // register index from READOUT_CTRL on
    // verilator lint_off UNUSEDSIGNAL
    // Reserved bits of READOUT_CTRL are dropped.
    input logic [WordBits-1:0] write_data_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [2:0] read_word_i,
    // verilator lint_off UNUSEDSIGNAL
    // The strobe event only feeds the sticky errors.
    input dtau_readout_status_t status_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic write_error_o,  // refused write to write_word_i
    output logic [RegBits-1:0] read_value_o,
    output dtau_readout_ctrl_t ctrl_o,
    output logic marks_clear_o
);

  // ---------------------------------------------------------------------------
  // FIELDS AND LIMITS
  // ---------------------------------------------------------------------------

  localparam logic [2:0] CtrlWord = RegReadoutCtrl[4:2];
  localparam logic [2:0] StatusWord = RegReadoutStatus[4:2];
  localparam logic [2:0] EventWord = RegReadoutEvent[4:2];
  localparam logic [2:0] L1aCountWord = RegReadoutL1aCount[4:2];
  localparam logic [2:0] LossCountWord = RegReadoutLossCount[4:2];
  localparam logic [2:0] SkipCountWord = RegReadoutSkipCount[4:2];
  localparam logic [2:0] EccCountWord = RegReadoutEccCount[4:2];

  localparam int unsigned L1aLatLsb = 4;
  localparam int unsigned BusyOnLsb = 16;
  localparam int unsigned BusyOffLsb = 24;
  localparam int unsigned OccStride = 8;  // READOUT_STATUS fields
  localparam int unsigned BusyBit = 30;
  localparam int unsigned NotSyncBit = 31;
  localparam int unsigned GapBit = 31;  // READOUT_EVENT

  // The largest recorded A is D + 5 + q, and q is at most 102 with a 10-bit
  // release latency.
  localparam int unsigned L1aLatMax = Cfg.ReadoutXings + 5 + (1 << ReleaseLatBits) / CyclesPerBx;
  localparam int unsigned BusyOnMax = Cfg.DerandFragments - Cfg.BusyReaction;

  localparam dtau_readout_ctrl_t CtrlReset = '{
      enable: 1'b0,
      l1a_lat: L1aLatBits'(L1aLatReset),
      busy_on: OccBits'(BusyOnMax),
      busy_off: OccBits'(Cfg.DerandFragments / 4)
  };

  dtau_readout_ctrl_t written;
  logic               ctrl_legal;

  assign written = '{
          enable: write_data_i[0],
          l1a_lat: write_data_i[L1aLatLsb+:L1aLatBits],
          busy_on: write_data_i[BusyOnLsb+:OccBits],
          busy_off: write_data_i[BusyOffLsb+:OccBits]
      };

  assign ctrl_legal = 32'(written.l1a_lat) >= L1aLatMin && 32'(written.l1a_lat) <= L1aLatMax &&
      written.busy_on != '0 && 32'(written.busy_on) <= BusyOnMax &&
      written.busy_off != '0 && written.busy_off <= written.busy_on;

  assign write_error_o = write_word_i == EventWord || write_word_i == CtrlWord && !ctrl_legal;

  // ---------------------------------------------------------------------------
  // READOUT_CTRL AND MARKS CLEAR
  // ---------------------------------------------------------------------------

  dtau_readout_ctrl_t ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= CtrlReset;
    end else if (write_i && write_word_i == CtrlWord && ctrl_legal) begin
      ctrl_q <= written;
    end
  end

  assign ctrl_o = ctrl_q;

  // The clear leaves a flop so that no path runs from the AXI request
  // through the block. The derandomizer sets the marks on the next edge,
  // which ends the cycle after the write handshake.
  logic marks_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marks_clear_q <= 1'b0;
    end else begin
      marks_clear_q <= write_i && write_word_i == StatusWord;
    end
  end

  assign marks_clear_o = marks_clear_q;

  // ---------------------------------------------------------------------------
  // COUNTS
  // ---------------------------------------------------------------------------

  localparam int unsigned CountBits = ReadoutCountBits;

  logic [CountBits-1:0] l1a_q;
  logic [CountBits-1:0] sent_q;
  logic [CountBits-1:0] truncated_q;
  logic [CountBits-1:0] lost_q;
  logic [CountBits-1:0] no_data_q;
  logic [CountBits-1:0] skipped_q;
  logic [CountBits-1:0] sec_q;
  logic [CountBits-1:0] ded_q;
  logic                 l1a_clear;
  logic                 loss_clear;
  logic                 skip_clear;
  logic                 ecc_clear;

  assign l1a_clear  = write_i && write_word_i == L1aCountWord;
  assign loss_clear = write_i && write_word_i == LossCountWord;
  assign skip_clear = write_i && write_word_i == SkipCountWord;
  assign ecc_clear  = write_i && write_word_i == EccCountWord;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1a_q <= '0;
      sent_q <= '0;
      truncated_q <= '0;
      lost_q <= '0;
      no_data_q <= '0;
      skipped_q <= '0;
      sec_q <= '0;
      ded_q <= '0;
    end else begin
      l1a_q <= CountBits'(next_count(32'(l1a_q), CountBits, status_i.ev_l1a, l1a_clear));
      sent_q <= CountBits'(next_count(32'(sent_q), CountBits, status_i.ev_sent, l1a_clear));
      truncated_q <= CountBits'(next_count(
          32'(truncated_q), CountBits, status_i.ev_truncated, loss_clear
      ));
      lost_q <= CountBits'(next_count(32'(lost_q), CountBits, status_i.ev_lost, loss_clear));
      no_data_q <= CountBits'(next_count(
          32'(no_data_q), CountBits, status_i.ev_no_data, skip_clear
      ));
      skipped_q <= CountBits'(next_count(
          32'(skipped_q), CountBits, status_i.ev_skipped, skip_clear
      ));
      sec_q <= CountBits'(next_count(32'(sec_q), CountBits, status_i.ev_sec, ecc_clear));
      ded_q <= CountBits'(next_count(32'(ded_q), CountBits, status_i.ev_ded, ecc_clear));
    end
  end

  // ---------------------------------------------------------------------------
  // READ VALUES
  // ---------------------------------------------------------------------------

  always_comb begin
    read_value_o = '0;
    unique case (read_word_i)
      CtrlWord: begin
        read_value_o[0] = ctrl_q.enable;
        read_value_o[L1aLatLsb+:L1aLatBits] = ctrl_q.l1a_lat;
        read_value_o[BusyOnLsb+:OccBits] = ctrl_q.busy_on;
        read_value_o[BusyOffLsb+:OccBits] = ctrl_q.busy_off;
      end
      StatusWord: begin
        read_value_o[0+:OccBits] = status_i.payload_occ;
        read_value_o[OccStride+:OccBits] = status_i.desc_occ;
        read_value_o[2*OccStride+:OccBits] = status_i.payload_high;
        read_value_o[3*OccStride+:OccBits] = status_i.desc_high;
        read_value_o[BusyBit] = status_i.busy;
        read_value_o[NotSyncBit] = status_i.not_sync;
      end
      EventWord: begin
        read_value_o[EventNumBits-1:0] = status_i.next_event;
        read_value_o[GapBit] = status_i.gap_pending;
      end
      L1aCountWord: read_value_o = {sent_q, l1a_q};
      LossCountWord: read_value_o = {lost_q, truncated_q};
      SkipCountWord: read_value_o = {skipped_q, no_data_q};
      EccCountWord: read_value_o = {ded_q, sec_q};
      default: read_value_o = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  ctrl_always_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(ctrl_q.l1a_lat) >= L1aLatMin && 32'(ctrl_q.l1a_lat) <= L1aLatMax &&
    ctrl_q.busy_off != '0 && ctrl_q.busy_off <= ctrl_q.busy_on &&
    32'(ctrl_q.busy_on) <= BusyOnMax);

  lost_never_wraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &lost_q && !loss_clear |=> &lost_q);

  // verilator lint_on SYNCASYNCNET

endmodule
