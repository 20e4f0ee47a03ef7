module dtau_readout_order_sva #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           l1a_i,
    input logic                           ecr_i,
    input dtau_pkg::dtau_timing_status_t  timing_i,
    input dtau_pkg::dtau_readout_ctrl_t   ctrl_i,
    input dtau_pkg::dtau_daq_t            daq_tx_o,
    input logic                           daq_ready_i,
    input dtau_pkg::dtau_readout_status_t status_o
);

  import dtau_pkg::*;

  localparam int unsigned Descs = Cfg.DerandDescs;
  localparam int unsigned DescBits = $clog2(Descs);
  localparam int unsigned GapBit = 14;
  localparam int unsigned NotSyncBit = 15;

  default clocking @(posedge clk_i);
  endclocking

  // PORT
  logic handshake;
  logic sof_taken;
  logic eof_taken;

  assign handshake = daq_tx_o.valid && daq_ready_i;
  assign sof_taken = handshake && daq_tx_o.sof;
  assign eof_taken = handshake && daq_tx_o.eof;

  // STROBES AND DECISION
  logic                    counted;
  logic                    l1a_taken;
  logic                    ecr_taken;
  logic                    l1a_q;
  logic                    ecr_q;
  logic [EventNumBits-1:0] event_q;
  logic                    not_sync_q;
  logic                    gap_q;
  logic [     OccBits-1:0] queued_q;
  logic [EventNumBits-1:0] event_now;
  logic                    not_sync_now;
  logic                    skip;
  logic                    lose;
  logic                    queue;

  assign counted      = !timing_i.locked || timing_i.bx_start;
  assign l1a_taken    = l1a_i && counted;
  assign ecr_taken    = ecr_i && counted;
  assign event_now    = ecr_q ? '0 : event_q;
  assign not_sync_now = not_sync_q && !ecr_q;
  assign skip         = l1a_q && !ctrl_i.enable;
  assign lose         = l1a_q && ctrl_i.enable && (queued_q == OccBits'(Descs));
  assign queue        = l1a_q && ctrl_i.enable && (queued_q != OccBits'(Descs));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1a_q      <= 1'b0;
      ecr_q      <= 1'b0;
      event_q    <= '0;
      not_sync_q <= 1'b1;
      gap_q      <= 1'b0;
      queued_q   <= '0;
    end else begin
      l1a_q <= l1a_taken;
      ecr_q <= ecr_taken;
      if (l1a_q) begin
        event_q <= event_now + 1'b1;
      end else if (ecr_q) begin
        event_q <= '0;
      end
      if (ecr_q) begin
        not_sync_q <= 1'b0;
      end
      if (skip || lose) begin
        gap_q <= 1'b1;
      end else if (queue) begin
        gap_q <= 1'b0;
      end
      queued_q <= queued_q + OccBits'(queue) - OccBits'(eof_taken);
    end
  end

  // EXPECTED FRAGMENTS
  // Every queued L1A is followed here, in the order of the decisions.
  logic [EventNumBits-1:0] expect_event_q                                            [Descs];
  logic                    expect_gap_q                                              [Descs];
  logic                    expect_not_sync_q                                         [Descs];
  logic [    DescBits-1:0] write_index_q;
  logic [    DescBits-1:0] read_index_q;
  logic [EventNumBits-1:0] sent_event_q;  // event number of the fragment on the port
  logic                    event_word_q;  // next handshake is word 1
  logic                    inside_q;  // word 0 taken, last word not yet

  always_ff @(posedge clk_i) begin
    if (queue) begin
      expect_event_q[write_index_q]    <= event_now;
      expect_gap_q[write_index_q]      <= gap_q;
      expect_not_sync_q[write_index_q] <= not_sync_now;
    end
    if (sof_taken) begin
      sent_event_q <= expect_event_q[read_index_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      event_word_q  <= 1'b0;
      inside_q      <= 1'b0;
    end else begin
      if (queue) begin
        write_index_q <= write_index_q + 1'b1;
      end
      if (eof_taken) begin
        read_index_q <= read_index_q + 1'b1;
      end
      if (handshake) begin
        event_word_q <= daq_tx_o.sof;
        inside_q     <= !daq_tx_o.eof;
      end
    end
  end

  // PROPERTIES
  l1a_taken_decided :
  assert property (disable iff (!rst_ni) l1a_taken |=> status_o.ev_l1a);

  l1a_ignored :
  assert property (disable iff (!rst_ni) !l1a_taken |=> !status_o.ev_l1a);

  skipped_as_specified :
  assert property (disable iff (!rst_ni) l1a_taken ##1 !ctrl_i.enable |-> status_o.ev_skipped);

  lost_as_specified :
  assert property (disable iff (!rst_ni) status_o.ev_lost == lose);

  no_outcome_without_l1a :
  assert property (disable iff (!rst_ni) !l1a_q |-> !status_o.ev_skipped && !status_o.ev_lost);

  queued_count :
  assert property (disable iff (!rst_ni) status_o.desc_occ == queued_q);

  next_event_as_specified :
  assert property (disable iff (!rst_ni) l1a_q || ecr_q |=> status_o.next_event == $past(
      l1a_q ? event_now + 1'b1 : '0
  ));

  next_event_held :
  assert property (disable iff (!rst_ni) !(l1a_q || ecr_q) |=> $stable(status_o.next_event));

  gap_pending_as_specified :
  assert property (disable iff (!rst_ni) status_o.gap_pending == gap_q);

  no_fragment_unqueued :
  assert property (disable iff (!rst_ni) eof_taken |-> queued_q != '0);

  fragment_ends_after_start :
  assert property (disable iff (!rst_ni) eof_taken |-> inside_q || daq_tx_o.sof);

  header_in_order :
  assert property (disable iff (!rst_ni)
      sof_taken |-> daq_tx_o.data[31:24] == FragmentMarker
      && daq_tx_o.data[GapBit] == expect_gap_q[read_index_q]
      && daq_tx_o.data[NotSyncBit] == expect_not_sync_q[read_index_q]);

  event_number_in_order :
  assert property (disable iff (!rst_ni)
      handshake && event_word_q |-> daq_tx_o.data == WordBits'(sent_event_q)
      && !daq_tx_o.sof && !daq_tx_o.eof);

endmodule
