// Region and exchange registers and the per-lane counts of the exchange lanes.
module dtau_csr_exch
  import dtau_pkg::*;
  import dtau_csr_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Taken only to keep one parameter list across every unit.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned RegBits = 32
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Reserved bits of the three registers are dropped.
    input logic [WordBits-1:0] write_data_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic region_id_write_i,
    input logic exch_id_write_i,
    input logic exch_mask_write_i,
    input logic status_clear_i,  // EXCH_STATUS of clear_lane_i
    input logic count_clear_i,  // EXCH_COUNT of clear_lane_i
    input logic [$clog2(NumExchLanes)-1:0] clear_lane_i,
    // verilator lint_off UNUSEDSIGNAL
    // The mask and down events only feed the sticky errors.
    input dtau_exch_status_t [NumExchLanes-1:0] exch_status_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [RegionIdBits-1:0] region_id_o,
    output logic [1:0][RegionIdBits-1:0] exch_id_o,
    output logic [NumExchLanes-1:0] exch_mask_o,
    output logic [NumExchLanes-1:0][RegBits-1:0] status_o,
    output logic [NumExchLanes-1:0][RegBits-1:0] count_o
);

  localparam int unsigned CountBits = 8;
  localparam int unsigned AboveIdLsb = 8;  // EXCH_ID [13:8]

  // ---------------------------------------------------------------------------
  // REGION AND EXCHANGE REGISTERS
  // ---------------------------------------------------------------------------

  logic [RegionIdBits-1:0]                   region_id_q;
  logic [             1:0][RegionIdBits-1:0] exch_id_q;  // [0] below, [1] above
  logic [NumExchLanes-1:0]                   exch_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_id_q <= '0;
      exch_id_q   <= '0;
      exch_mask_q <= '0;
    end else begin
      if (region_id_write_i) region_id_q <= write_data_i[RegionIdBits-1:0];
      if (exch_id_write_i) begin
        exch_id_q[0] <= write_data_i[RegionIdBits-1:0];
        exch_id_q[1] <= write_data_i[AboveIdLsb+:RegionIdBits];
      end
      if (exch_mask_write_i) exch_mask_q <= write_data_i[NumExchLanes-1:0];
    end
  end

  assign region_id_o = region_id_q;
  assign exch_id_o   = exch_id_q;
  assign exch_mask_o = exch_mask_q;

  // ---------------------------------------------------------------------------
  // LANE COUNTS
  // ---------------------------------------------------------------------------

  for (genvar lane = 0; lane < NumExchLanes; lane++) begin : gen_lane
    logic             [CountBits-1:0] crc_q;
    logic             [CountBits-1:0] framing_q;
    logic             [CountBits-1:0] window_q;
    logic             [CountBits-1:0] id_q;
    logic             [CountBits-1:0] bx_q;
    logic             [CountBits-1:0] playback_q;
    logic             [CountBits-1:0] bank_q;
    dtau_exch_class_e                 last_cls_q;
    logic                             status_clear;
    logic                             count_clear;

    assign status_clear = status_clear_i && 32'(clear_lane_i) == lane;
    assign count_clear  = count_clear_i && 32'(clear_lane_i) == lane;

    // The lane shows the class of crossing n in the cycle that counts it. It
    // is registered here so that a read sees the class and its count together.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        crc_q <= '0;
        framing_q <= '0;
        window_q <= '0;
        id_q <= '0;
        bx_q <= '0;
        playback_q <= '0;
        bank_q <= '0;
        last_cls_q <= ExchGood;
      end else begin
        crc_q <= CountBits'(next_count(
            32'(crc_q), CountBits, exch_status_i[lane].ev_crc, status_clear
        ));
        framing_q <= CountBits'(next_count(
            32'(framing_q), CountBits, exch_status_i[lane].ev_framing, status_clear
        ));
        window_q <= CountBits'(next_count(
            32'(window_q), CountBits, exch_status_i[lane].ev_window, status_clear
        ));
        id_q <= CountBits'(next_count(
            32'(id_q), CountBits, exch_status_i[lane].ev_id, count_clear
        ));
        bx_q <= CountBits'(next_count(
            32'(bx_q), CountBits, exch_status_i[lane].ev_bx, count_clear
        ));
        playback_q <= CountBits'(next_count(
            32'(playback_q), CountBits, exch_status_i[lane].ev_playback, count_clear
        ));
        bank_q <= CountBits'(next_count(
            32'(bank_q), CountBits, exch_status_i[lane].ev_bank, count_clear
        ));
        last_cls_q <= exch_status_i[lane].last_cls;
      end
    end

    assign status_o[lane] = {
      window_q, framing_q, crc_q, 1'b0, last_cls_q, 2'b0, exch_status_i[lane].state
    };
    assign count_o[lane] = {bank_q, playback_q, bx_q, id_q};

    // -------------------------------------------------------------------------
    // ASSERTIONS
    // -------------------------------------------------------------------------

    // The reset only disables the checks here, it is not sampled by logic.
    // verilator lint_off SYNCASYNCNET

    window_never_wraps :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      &window_q && !status_clear |=> &window_q);

    clear_with_event_reads_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_clear && exch_status_i[lane].ev_bank |=> bank_q == CountBits'(1));

    // verilator lint_on SYNCASYNCNET
  end

endmodule
