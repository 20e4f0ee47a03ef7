module dtau_readout_order_props #(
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
    input dtau_pkg::dtau_readout_status_t status_o,
    input dtau_pkg::dtau_rel_t            rel_i
);

  import dtau_pkg::*;

  localparam int unsigned Descs = Cfg.DerandDescs;
  localparam int unsigned GapBit = 14;
  localparam int unsigned NotSyncBit = 15;

  // PORT
  logic handshake;
  logic sof_taken;
  logic eof_taken;

  assign handshake = daq_tx_o.valid && daq_ready_i;
  assign sof_taken = handshake && daq_tx_o.sof;
  assign eof_taken = handshake && daq_tx_o.eof;

  // STROBES AND DECISION
  logic                    counted;
  logic                    l1a_q;
  logic                    ecr_q;
  logic [EventNumBits-1:0] event_q;
  logic                    not_sync_q;
  logic                    gap_q;
  logic [     OccBits-1:0] queued_q;  // fragments queued and not yet sent
  logic [EventNumBits-1:0] event_now;
  logic                    not_sync_now;
  logic                    skip;
  logic                    lose;
  logic                    queue;

  assign counted      = !timing_i.locked || timing_i.bx_start;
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
      l1a_q <= l1a_i && counted;
      ecr_q <= ecr_i && counted;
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

  // TRACKED L1A
  // The latency buffer is cut, so the release input reaches nothing else and
  // serves as the free choice of the L1A to follow.
  logic pick;

  assign pick = rel_i.start;

  typedef enum logic [1:0] {
    TokenFree,
    TokenQueued,
    TokenOnPort,
    TokenDone
  } token_e;

  token_e                    token_q;
  logic   [     OccBits-1:0] ahead_q;  // fragments still to end before it starts
  logic   [EventNumBits-1:0] token_event_q;
  logic                      token_gap_q;
  logic                      token_not_sync_q;
  logic                      event_word_q;  // next handshake is its word 1
  logic                      token_picked;
  logic                      token_next;  // its header is the next word 0

  assign token_picked = pick && l1a_q && (token_q == TokenFree);
  assign token_next   = (token_q == TokenQueued) && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q          <= TokenFree;
      ahead_q          <= '0;
      token_event_q    <= '0;
      token_gap_q      <= 1'b0;
      token_not_sync_q <= 1'b0;
      event_word_q     <= 1'b0;
    end else begin
      if (token_picked) begin
        token_q          <= queue ? TokenQueued : TokenDone;
        ahead_q          <= queued_q - OccBits'(eof_taken);
        token_event_q    <= event_now;
        token_gap_q      <= gap_q;
        token_not_sync_q <= not_sync_now;
      end else if (token_q == TokenQueued) begin
        if (eof_taken && ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end
        if (sof_taken && token_next) begin
          token_q <= TokenOnPort;
        end
      end else if (token_q == TokenOnPort && eof_taken) begin
        token_q <= TokenDone;
      end
      if (handshake) begin
        event_word_q <= sof_taken && token_next;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      l1a_taken_once : assert (status_o.ev_l1a == l1a_q);
      skipped_as_specified : assert (status_o.ev_skipped == skip);
      lost_as_specified : assert (status_o.ev_lost == lose);
      queued_count : assert (status_o.desc_occ == queued_q);
      next_event_as_specified : assert (status_o.next_event == event_q);
      gap_pending_as_specified : assert (status_o.gap_pending == gap_q);
      no_fragment_unqueued : assert (!eof_taken || queued_q != '0);
      tracked_not_overtaken : assert (!(token_next && eof_taken));
      if (sof_taken && token_next) begin
        tracked_header :
        assert (daq_tx_o.data[31:24] == FragmentMarker && daq_tx_o.data[GapBit] == token_gap_q
                && daq_tx_o.data[NotSyncBit] == token_not_sync_q);
      end
      if (handshake && event_word_q) begin
        tracked_event_number :
        assert (daq_tx_o.data == WordBits'(token_event_q) && !daq_tx_o.sof && !daq_tx_o.eof);
      end
    end
  end

endmodule
