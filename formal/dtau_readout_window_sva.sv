module dtau_readout_window_sva
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     l1a_i,
    input dtau_timing_status_t                      timing_i,
    input dtau_rel_t                                rel_i,
    input dtau_readout_ctrl_t                       ctrl_i,
    input logic                [ReleaseLatBits-1:0] release_lat_i,
    input dtau_link_t          [  ReadoutLinks-1:0] link_tx_i,
    input logic                                     queue,
    input logic                                     data,
    input logic                                     no_data,
    input logic                                     write_next,
    input logic                                     read_next,
    input logic                                     row_valid,
    input logic                [               2:0] row_index,
    input dtau_readout_row_t                        row
);

  localparam int unsigned Xings = Cfg.ReadoutXings;
  localparam int unsigned Ring = Xings + 16;  // crossings kept by the check
  localparam int unsigned Flight = 8;  // releases whose frames are still on the links
  localparam int unsigned Requests = 4;
  localparam int unsigned RowDeadline = 19;  // cycles from the request to the last row

  function automatic int link_offset(int unsigned link);
    if (link == DitauLink) return DitauOffset;
    if (link == SumsLink) return SumsOffset;
    return OutputOffset;
  endfunction

  function automatic int last_word(int unsigned row_number);
    return row_number == ReadoutRows - 1 ? ReadoutWords - 1 : 2 * row_number + 1;
  endfunction

  // LOCK AND CROSSINGS
  int unsigned latency_q;  // A
  int unsigned release_q;  // L
  int unsigned strobes_q;
  int unsigned releases_q;
  int unsigned epoch_q;  // changes in every unlocked cycle
  int unsigned cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_q  <= 0;
      release_q  <= 1;
      strobes_q  <= 0;
      releases_q <= 0;
      epoch_q    <= 0;
      cycle_q    <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (!timing_i.locked) begin
        latency_q  <= ctrl_i.l1a_lat;
        release_q  <= release_lat_i == '0 ? 1 : release_lat_i;
        strobes_q  <= 0;
        releases_q <= 0;
        epoch_q    <= epoch_q + 1;
      end else begin
        if (timing_i.bx_start) strobes_q <= strobes_q + 1;
        if (rel_i.start) releases_q <= releases_q + 1;
      end
    end
  end

  // FRAMES OF EACH RELEASE
  logic [WordBits-1:0] words_q[Ring][ReadoutLinks][ReadoutWords];
  int unsigned ring_epoch_q[Ring];
  int unsigned ring_index_q[Ring];
  int ring_age_q[Ring];  // last age captured
  logic flight_q[Flight];
  int unsigned flight_slot_q[Flight];
  int flight_age_q[Flight];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int f = 0; f < Flight; f++) begin
        flight_q[f] <= 1'b0;
      end
      for (int s = 0; s < Ring; s++) begin
        ring_epoch_q[s] <= 0;
        ring_age_q[s]   <= -1;
      end
    end else begin
      for (int f = 0; f < Flight; f++) begin
        if (flight_q[f]) begin
          for (int link = 0; link < ReadoutLinks; link++) begin
            int word;
            word = flight_age_q[f] - link_offset(link);
            if (word >= 0 && word < ReadoutWords) begin
              words_q[flight_slot_q[f]][link][word] <= link_tx_i[link].data;
            end
          end
          ring_age_q[flight_slot_q[f]] <= flight_age_q[f];
          flight_age_q[f] <= flight_age_q[f] + 1;
          if (flight_age_q[f] >= DitauOffset + ReadoutWords) flight_q[f] <= 1'b0;
        end
      end
      if (timing_i.locked && rel_i.start) begin
        automatic int free = -1;
        for (int f = Flight - 1; f >= 0; f--) begin
          if (!flight_q[f] || flight_age_q[f] >= DitauOffset + ReadoutWords) free = f;
        end
        if (free >= 0) begin
          flight_q[free] <= 1'b1;
          flight_slot_q[free] <= releases_q % Ring;
          flight_age_q[free] <= 1;
          ring_epoch_q[releases_q%Ring] <= epoch_q;
          ring_index_q[releases_q%Ring] <= releases_q;
          ring_age_q[releases_q%Ring] <= 0;
        end
      end
    end
  end

  // ACCEPTED CROSSING
  logic        taken;
  logic        recorded;
  int          accepted;
  logic        taken_q;
  logic        recorded_q;
  int          accepted_q;
  int unsigned accepted_epoch_q;

  assign taken = l1a_i && (!timing_i.locked || timing_i.bx_start);
  assign accepted = int'(strobes_q) + 1 - int'(latency_q);
  assign recorded = timing_i.locked && timing_i.bx_start && accepted >= 0
      && latency_q >= 6 + (release_q + 1) / CyclesPerBx
      && latency_q <= Xings + 5 + (release_q + 1) / CyclesPerBx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      recorded_q <= 1'b0;
    end else begin
      taken_q <= taken;
      recorded_q <= recorded;
      accepted_q <= accepted;
      accepted_epoch_q <= epoch_q;
    end
  end

  // REQUESTS IN ORDER
  int          request_index_q[Requests];
  int unsigned request_epoch_q[Requests];
  int unsigned request_cycle_q[Requests];
  int unsigned head_q;
  int unsigned tail_q;
  logic        pending;

  assign pending = tail_q != head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= 0;
      tail_q <= 0;
    end else begin
      if (queue && data) begin
        request_index_q[tail_q%Requests] <= accepted_q;
        request_epoch_q[tail_q%Requests] <= accepted_epoch_q;
        request_cycle_q[tail_q%Requests] <= cycle_q;
        tail_q <= tail_q + 1;
      end
      if (row_valid && row_index == 3'(ReadoutRows - 1) && pending) head_q <= head_q + 1;
    end
  end

  // ROW AGAINST THE FRAMES
  logic [ReadoutLinks-1:0][PairDataBits-1:0] pair;
  logic [ReadoutLinks-1:0]                   pair_ded;

  for (genvar link = 0; link < ReadoutLinks; link++) begin : gen_decode
    // verilator lint_off UNUSEDSIGNAL
    logic [PairCodeBits-1:0] fixed;
    logic                    sec;
    // verilator lint_on UNUSEDSIGNAL

    dtau_secded_dec #(
        .Cfg     (Cfg),
        .DataBits(PairDataBits)
    ) u_dec (
        .code_i(row[link*PairCodeBits+:PairCodeBits]),
        .code_o(fixed),
        .data_o(pair[link]),
        .sec_o (sec),
        .ded_o (pair_ded[link])
    );
  end

  logic row_source_ok;  // the row belongs to a written crossing of the L1A's lock
  logic row_data_ok;  // every pair without an uncorrectable error holds the sent words
  logic row_in_time;

  always_comb begin
    automatic int unsigned slot = 0;
    automatic int unsigned front = head_q % Requests;
    automatic int word = 2 * row_index;
    row_source_ok = 1'b0;
    row_data_ok   = 1'b0;
    row_in_time   = 1'b0;
    if (pending && request_index_q[front] >= 0) begin
      slot = request_index_q[front] % Ring;
      row_source_ok = ring_epoch_q[slot] == request_epoch_q[front]
          && ring_index_q[slot] == request_index_q[front]
          && ring_age_q[slot] >= DitauOffset + last_word(row_index);
      row_in_time = cycle_q - request_cycle_q[front] <= RowDeadline;
      row_data_ok = 1'b1;
      for (int link = 0; link < ReadoutLinks; link++) begin
        if (!pair_ded[link]) begin
          if (row_index == 3'(ReadoutRows - 1)) begin
            // Link 0 keeps the output test bits of the crossing in [39:32]
            row_data_ok &= pair[link][WordBits-1:0] == words_q[slot][link][ReadoutWords-1]
                && pair[link][2*WordBits-1:WordBits+8] == '0
                && (link == 0 || pair[link][WordBits+7:WordBits] == '0);
          end else begin
            row_data_ok &= pair[link] == {words_q[slot][link][word+1], words_q[slot][link][word]};
          end
        end
      end
    end
  end

  // PROPERTIES
  no_data_by_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue |-> taken_q && no_data == !recorded_q);

  read_meets_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_next && read_next));

  row_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid |-> pending);

  row_of_accepted_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid |-> row_source_ok);

  row_written_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid |-> row_data_ok);

  rows_two_in_a_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid ##1 row_valid |=> !row_valid);

  rows_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid |-> row_in_time);

endmodule
