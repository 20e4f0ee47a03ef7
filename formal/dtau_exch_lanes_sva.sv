module dtau_exch_lanes_sva (
    input logic clk_i,
    input logic rst_ni,
    input dtau_pkg::dtau_link_t [dtau_pkg::NumExchLanes-1:0] link_i,
    input logic xing_start_i,
    input dtau_pkg::dtau_tag_t xing_tag_i,
    input logic [1:0][dtau_pkg::RegionIdBits-1:0] exch_id_i,
    input logic [dtau_pkg::NumExchLanes-1:0] result_valid_o,
    input dtau_pkg::dtau_exch_result_t [dtau_pkg::NumExchLanes-1:0] result_o
);

  import dtau_pkg::*;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned ResultDelay = 13;  // R + 58
  localparam int unsigned IdRead = 4;  // R + 49

  // CROSSING HISTORY
  // The next crossing may start before the result, so the tag moves on to
  // a second register. Bit d of start_q and entry d of pins_q are d cycles old.
  logic       [  ResultDelay:1]                   start_q;
  dtau_link_t [ResultDelay-1:1][NumExchLanes-1:0] pins_q;
  dtau_tag_t                                      tag_q;
  dtau_tag_t                                      result_tag_q;
  logic       [            1:0][RegionIdBits-1:0] expect_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[ResultDelay-1:1], xing_start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    pins_q <= {pins_q[ResultDelay-2:1], link_i};
    if (xing_start_i) tag_q <= xing_tag_i;
    if (start_q[CyclesPerBx-1]) result_tag_q <= tag_q;
    if (start_q[IdRead]) expect_id_q <= exch_id_i;
  end

  // FRAME CHECKS FROM THE PINS
  // Word 0 may come 1 to 3 cycles after the start, so in the result cycle
  // it is 12 to 10 cycles old. CRC is left to the lane bench.
  logic [NumExchLanes-1:0] no_window;
  logic [NumExchLanes-1:0] framing_bad;
  logic [NumExchLanes-1:0] id_bad;
  logic [NumExchLanes-1:0] bx_bad;
  logic [NumExchLanes-1:0] playback_bad;
  logic [NumExchLanes-1:0] bank_bad;
  logic [NumExchLanes-1:0] not_usable;

  always_comb begin
    for (int lane = 0; lane < NumExchLanes; lane++) begin
      int          first;
      logic [31:0] header;
      first = 0;
      for (int age = ResultDelay - 1; age >= ResultDelay - 3; age--) begin
        if (pins_q[age][lane].valid && pins_q[age][lane].sof) first = age;
      end
      no_window[lane] = first == 0;
      framing_bad[lane] = 1'b0;
      header = '0;
      for (int age = ResultDelay - 3; age <= ResultDelay - 1; age++) begin
        if (age == first) header = pins_q[age][lane].data;
      end
      for (int age = 1; age < ResultDelay - 1; age++) begin
        if (!no_window[lane] && age < first && age >= first - 9 &&
            (!pins_q[age][lane].valid || pins_q[age][lane].sof)) begin
          framing_bad[lane] = 1'b1;
        end
      end
      id_bad[lane] = header[24:22] != 3'd0 || header[13] != 1'(lane % 2) ||
          header[30:25] != expect_id_q[lane/2];
      bx_bad[lane] = header[11:0] != result_tag_q.bx || header[12] != result_tag_q.bc0;
      playback_bad[lane] = header[31];
      bank_bad[lane] = header[19] != result_tag_q.bank;
      not_usable[lane] = no_window[lane] || framing_bad[lane] || id_bad[lane] || bx_bad[lane] ||
          playback_bad[lane] || bank_bad[lane] || result_tag_q.exch_mask[lane] ||
          result_tag_q.playback;
    end
  end

  // PROPERTIES
  logic [NumExchLanes-1:0] used;

  always_comb begin
    for (int lane = 0; lane < NumExchLanes; lane++) used[lane] = result_o[lane].used;
  end

  lanes_judge_on_time :
  assert property (xing_start_i |-> ##ResultDelay result_valid_o == '1);

  lanes_judge_only_on_time :
  assert property (result_valid_o != '0 |-> $past(xing_start_i, ResultDelay));

  unusable_lane_unused :
  assert property (xing_start_i |-> ##ResultDelay(not_usable & used) == '0);

endmodule
