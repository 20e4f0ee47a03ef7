// LUT error counts, error capture and drop sums of the register block.
module dtau_csr_counters
  import dtau_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Taken only to keep one parameter list across every unit.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned RegBits = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Init done goes to LUT_STATUS directly.
    input  dtau_lut_status_t               lut_status_i,
    // verilator lint_on UNUSEDSIGNAL
    input  dtau_drop_t                     drop_i,
    // verilator lint_off UNUSEDSIGNAL
    // The e/gamma pre-sort count is the tau one and is summed once, and jets
    // have no pre-sort.
    input  dtau_drop_t                     eg_drop_i,
    input  dtau_drop_t                     jet_drop_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                           clear_lut_count_i,
    input  logic                           clear_capture_i,
    input  logic                           clear_drop_i,
    input  logic                           clear_eg_drop_i,
    input  logic                           clear_jet_drop_i,
    output logic             [RegBits-1:0] lut_err_count_o,
    output logic             [RegBits-1:0] lut_err_capture_o,
    output logic             [RegBits-1:0] drop_count_o,
    output logic             [RegBits-1:0] eg_drop_count_o,
    output logic             [RegBits-1:0] jet_drop_count_o
);

  localparam int unsigned SumBits = 16;
  localparam int unsigned CaptureValidBit = 31;

  logic [SumBits-1:0] sec_count_q;
  logic [SumBits-1:0] ded_count_q;
  logic [SumBits-1:0] presort_sum_q;
  logic [SumBits-1:0] sort_sum_q;
  logic [SumBits-1:0] eg_sort_sum_q;
  logic [SumBits-1:0] jet_sort_sum_q;
  logic [RegBits-1:0] capture_q;

  // Saturating sum, an addition in the cycle of a clear starts from zero
  function automatic logic [SumBits-1:0] next_sum(logic [SumBits-1:0] sum,
                                                  logic [SumBits-1:0] increment, logic clear);
    logic [SumBits:0] total;
    // The clear is applied after the adder to keep the write handshake off
    // the carry chain.
    total = {1'b0, sum} + {1'b0, increment};
    if (clear) return increment;
    return total[SumBits] ? '1 : total[SumBits-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_count_q <= '0;
      ded_count_q <= '0;
      presort_sum_q <= '0;
      sort_sum_q <= '0;
      eg_sort_sum_q <= '0;
      jet_sort_sum_q <= '0;
      capture_q <= '0;
    end else begin
      sec_count_q <= next_sum(sec_count_q, SumBits'(lut_status_i.ev_sec), clear_lut_count_i);
      ded_count_q <= next_sum(ded_count_q, SumBits'(lut_status_i.ev_ded), clear_lut_count_i);
      presort_sum_q <= next_sum(
          presort_sum_q, drop_i.valid ? SumBits'(drop_i.presort) : '0, clear_drop_i
      );
      sort_sum_q <= next_sum(sort_sum_q, drop_i.valid ? SumBits'(drop_i.sort) : '0, clear_drop_i);
      eg_sort_sum_q <= next_sum(
          eg_sort_sum_q, eg_drop_i.valid ? SumBits'(eg_drop_i.sort) : '0, clear_eg_drop_i
      );
      jet_sort_sum_q <= next_sum(
          jet_sort_sum_q, jet_drop_i.valid ? SumBits'(jet_drop_i.sort) : '0, clear_jet_drop_i
      );

      // First uncorrectable error only
      if (lut_status_i.cap_valid && (!capture_q[CaptureValidBit] || clear_capture_i)) begin
        capture_q <= {
          1'b1,
          lut_status_i.cap_lut[1:0],
          lut_status_i.cap_bank,
          lut_status_i.cap_replica,
          lut_status_i.cap_lut[2],
          14'b0,
          lut_status_i.cap_addr
        };
      end else if (clear_capture_i) begin
        capture_q <= '0;
      end
    end
  end

  assign lut_err_count_o = {ded_count_q, sec_count_q};
  assign lut_err_capture_o = capture_q;
  assign drop_count_o = {sort_sum_q, presort_sum_q};
  assign eg_drop_count_o = RegBits'(eg_sort_sum_q);
  assign jet_drop_count_o = RegBits'(jet_sort_sum_q);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  capture_held_until_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture_q[CaptureValidBit] && !clear_capture_i |=> $stable(
      capture_q
  ));

  // verilator lint_on SYNCASYNCNET

endmodule
