module dtau_readout_window_props
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    localparam int unsigned Xings = Cfg.ReadoutXings,
    localparam int unsigned RamAddrBits = $clog2(ReadoutRows * Xings)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   track_i,
    input logic              [               2:0] track_row_i,
    input logic                                   locked,
    input logic                                   bx_start,
    input logic                                   rel_start,
    input logic              [    L1aLatBits-1:0] l1a_lat,
    input logic              [ReleaseLatBits-1:0] release_lat,
    input logic                                   l1a_i,
    input logic                                   queue,
    input logic                                   data,
    input logic                                   no_data,
    input logic                                   ram_req,
    input logic                                   ram_write,
    input logic              [   RamAddrBits-1:0] ram_addr,
    input dtau_readout_row_t                      ram_wdata,
    input dtau_readout_row_t                      ram_rdata,
    input logic                                   write_next,
    input logic                                   read_next,
    input logic                                   row_valid,
    input logic              [               2:0] row_index,
    input dtau_readout_row_t                      row
);

  localparam int unsigned SlotBits = $clog2(Xings);
  localparam int unsigned LeadBits = L1aLatBits + 2;
  localparam int unsigned AgeBits = 7;
  localparam int unsigned CheckedBits = PairCodeBits;

  // LOCK SAMPLES
  logic [    L1aLatBits-1:0] latency_q;  // A
  logic [ReleaseLatBits-1:0] release_q;  // L

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_q <= '0;
      release_q <= '0;
    end else if (!locked) begin
      latency_q <= l1a_lat;
      release_q <= release_lat == '0 ? ReleaseLatBits'(1) : release_lat;
    end
  end

  // CROSSINGS OF THE LOCK
  // Kept relative, so that the state stays bounded: the strobes still needed
  // before n = m - A reaches 0, the release count modulo D, and how many
  // phase 0 strobes are ahead of the release starts.
  logic        [L1aLatBits-1:0] lead_q;
  logic        [  SlotBits-1:0] release_slot_q;
  logic signed [           7:0] ahead_of_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
      release_slot_q <= '0;
      ahead_of_release_q <= '0;
    end else if (!locked) begin
      lead_q <= l1a_lat;
      release_slot_q <= '0;
      ahead_of_release_q <= '0;
    end else begin
      if (bx_start && lead_q != '0) lead_q <= lead_q - 1'b1;
      if (rel_start) release_slot_q <= release_slot_q + 1'b1;
      ahead_of_release_q <= ahead_of_release_q + 8'(bx_start) - 8'(rel_start);
    end
  end

  // RECORDED RULE
  // An L1A at local crossing m accepts n = m - A, recorded for n >= 0 and
  // 6 + q <= A <= D + 5 + q with q = floor((L + 1) / 10). The bounds are
  // compared as 10 (A - 5) > L + 1 and 10 (A - D - 5) <= L + 1, which need
  // no divide.
  int   newest_margin;
  int   oldest_margin;
  logic taken;
  logic recorded;
  logic taken_q;
  logic recorded_q;

  assign newest_margin = CyclesPerBx * (int'(latency_q) - 5) - int'(release_q) - 1;
  assign oldest_margin = CyclesPerBx * (int'(latency_q) - int'(Xings) - 5) - int'(release_q) - 1;
  assign taken = l1a_i && (!locked || bx_start);
  assign recorded = locked && bx_start && lead_q <= L1aLatBits'(1)
      && newest_margin > 0 && oldest_margin <= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      recorded_q <= 1'b0;
    end else begin
      taken_q <= taken;
      recorded_q <= recorded;
    end
  end

  // TRACKED CROSSING
  // One release of a lock, chosen by the oracle, and one row of it. The RAM
  // is a black box. Only the address of the tracked row is modelled, every
  // other read returns free data.
  logic armed_q;
  logic live_q;  // its lock still holds
  logic [SlotBits-1:0] slot_q;  // n mod D
  logic signed [LeadBits-1:0] target_lead_q;  // phase 0 strobes before the one with m - A = n
  logic [2:0] row_q;  // p
  logic [AgeBits-1:0] age_q;  // cycles since its release start
  logic [AgeBits-1:0] write_age;
  logic [RamAddrBits-1:0] tracked_addr;
  logic tracked_write;
  logic owner_q;  // the last write to the address was the row of this crossing
  logic [CheckedBits-1:0] stored_q;
  logic tracked_read_q;
  logic arming;
  logic signed [LeadBits-1:0] lead_now;  // for a strobe in this cycle

  assign write_age = row_q == 3'(ReadoutRows - 1) ? AgeBits'(DitauOffset + ReadoutWords - 1)
      : AgeBits'(DitauOffset + 1) + AgeBits'(2 * row_q);
  assign tracked_addr = RamAddrBits'(row_q) * RamAddrBits'(Xings) + RamAddrBits'(slot_q);
  assign arming = !armed_q && locked && rel_start && track_i;
  assign lead_now = arming ? LeadBits'(latency_q) - 1 - LeadBits'(ahead_of_release_q) : target_lead_q;
  assign tracked_write = armed_q && ram_req && ram_write && ram_addr == tracked_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      live_q <= 1'b0;
      slot_q <= '0;
      target_lead_q <= '0;
      row_q <= '0;
      age_q <= '0;
      owner_q <= 1'b0;
      tracked_read_q <= 1'b0;
    end else begin
      if (arming) begin
        armed_q <= 1'b1;
        live_q <= 1'b1;
        slot_q <= release_slot_q;
        target_lead_q <= lead_now - LeadBits'(bx_start);
        row_q <= track_row_i;
        age_q <= AgeBits'(1);
      end else begin
        if (!locked) live_q <= 1'b0;
        if (armed_q && !(&age_q)) age_q <= age_q + 1'b1;
        if (armed_q && bx_start && target_lead_q >= 0) target_lead_q <= target_lead_q - 1'b1;
      end
      if (tracked_write) owner_q <= age_q == write_age;
      tracked_read_q <= armed_q && ram_req && !ram_write && ram_addr == tracked_addr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tracked_write) stored_q <= ram_wdata[CheckedBits-1:0];
  end

  // TRACKED L1A
  // Rows leave in the order of the requests and a group ends before the
  // next one starts, so the tracked row is the first one after the last
  // rows of the requests ahead.
  logic       target_q;  // the L1A of the last cycle accepted the tracked crossing
  logic       request;
  logic       group_end;
  logic       delivered;
  logic [2:0] owed_q;  // requests whose last row has not left
  logic [2:0] owed_after;
  logic       waiting_q;
  logic [2:0] ahead_q;
  logic       ours;
  logic [1:0] row_valid_q;  // bit i: a row i + 1 cycles ago

  assign request = queue && data;
  assign group_end = row_valid && row_index == 3'(ReadoutRows - 1);
  assign delivered = row_valid && row_index == row_q;
  assign owed_after = owed_q - 3'(group_end);
  assign ours = waiting_q && delivered && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= 1'b0;
      owed_q <= '0;
      row_valid_q <= '0;
      waiting_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      target_q <= (arming || armed_q && live_q) && locked && bx_start && l1a_i && lead_now == 0;
      owed_q <= owed_after + 3'(request);
      row_valid_q <= {row_valid_q[0], row_valid};
      if (target_q && request) begin
        waiting_q <= 1'b1;
        ahead_q   <= owed_after;
      end else if (waiting_q) begin
        if (ours) begin
          waiting_q <= 1'b0;
        end else if (group_end) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      track_row_legal : assume (track_row_i < 3'(ReadoutRows));
      if (tracked_read_q) begin
        tracked_address_is_ram : assume (ram_rdata[CheckedBits-1:0] == stored_q);
      end

      no_data_by_rule : assert (!queue || taken_q && no_data == !recorded_q);
      read_meets_no_write : assert (!(write_next && read_next));
      no_row_unasked : assert (!row_valid || owed_q != '0);
      rows_two_in_a_row : assert (!(row_valid && &row_valid_q));
      tracked_row_of_crossing : assert (!ours || owner_q);
      tracked_row_written_data : assert (!ours || row[CheckedBits-1:0] == stored_q);
    end
  end

endmodule
