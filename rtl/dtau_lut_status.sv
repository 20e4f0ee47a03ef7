// Error events, first capture and init state of the six LUTs for the register block.
module dtau_lut_status #(
    parameter int unsigned Luts = 6,  // in the order of the capture codes
    parameter int unsigned SumBits = 8,  // events of all LUTs in one cycle
    localparam int unsigned BacklogBits = 16
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                       [Luts-1:0]              init_done_i,
    input  logic                       [Luts-1:0][SumBits-1:0] sec_count_i,
    input  logic                       [Luts-1:0][SumBits-1:0] ded_count_i,
    input  logic                       [Luts-1:0]              cap_valid_i,
    input  logic                       [Luts-1:0]              cap_bank_i,
    input  logic                       [Luts-1:0][        1:0] cap_replica_i,
    input  logic                       [Luts-1:0][       10:0] cap_addr_i,
    output dtau_pkg::dtau_lut_status_t                         lut_status_o
);

  import dtau_pkg::*;

  // EVENT SUM AND BACKLOG
  // The event bits carry one count per cycle. Events found together wait in
  // a saturating backlog and leave as one pulse per cycle, so the counters
  // in the register block see every one of them. The counts of the LUTs are
  // added in a stage of their own, because the sum and the backlog update
  // together miss the clock.
  logic [    SumBits-1:0] sec_sum;
  logic [    SumBits-1:0] ded_sum;
  logic [    SumBits-1:0] sec_sum_q;
  logic [    SumBits-1:0] ded_sum_q;
  logic [BacklogBits-1:0] sec_backlog_q;
  logic [BacklogBits-1:0] ded_backlog_q;
  logic [  BacklogBits:0] sec_pending;
  logic [  BacklogBits:0] ded_pending;
  logic                   ev_sec_q;
  logic                   ev_ded_q;

  always_comb begin
    sec_sum = '0;
    ded_sum = '0;
    for (int lut = 0; lut < Luts; lut++) begin
      sec_sum = sec_sum + sec_count_i[lut];
      ded_sum = ded_sum + ded_count_i[lut];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_sum_q <= '0;
      ded_sum_q <= '0;
    end else begin
      sec_sum_q <= sec_sum;
      ded_sum_q <= ded_sum;
    end
  end

  assign sec_pending = (BacklogBits + 1)'(sec_backlog_q) + (BacklogBits + 1)'(sec_sum_q);
  assign ded_pending = (BacklogBits + 1)'(ded_backlog_q) + (BacklogBits + 1)'(ded_sum_q);

  function automatic logic [BacklogBits-1:0] drain(logic [BacklogBits:0] pending);
    logic [BacklogBits:0] left;
    left = (pending == '0) ? '0 : pending - 1'b1;
    return left[BacklogBits] ? '1 : left[BacklogBits-1:0];
  endfunction

  // CAPTURE
  // The lowest LUT code wins when LUTs capture in one cycle. The capture
  // waits one cycle with the sum, so it stays beside its ev_ded pulse.
  logic                   cap_found_q;
  logic [LutCodeBits-1:0] cap_code;
  logic                   cap_bank;
  logic [            1:0] cap_replica;
  logic [           10:0] cap_addr;
  logic [LutCodeBits-1:0] cap_found_lut_q;
  logic                   cap_found_bank_q;
  logic [            1:0] cap_found_replica_q;
  logic [           10:0] cap_found_addr_q;
  logic                   cap_valid_q;
  logic [LutCodeBits-1:0] cap_lut_q;
  logic                   cap_bank_q;
  logic [            1:0] cap_replica_q;
  logic [           10:0] cap_addr_q;

  always_comb begin
    cap_code    = LutCodeBits'(Luts - 1);
    cap_bank    = cap_bank_i[Luts-1];
    cap_replica = cap_replica_i[Luts-1];
    cap_addr    = cap_addr_i[Luts-1];
    for (int lut = Luts - 2; lut >= 0; lut--) begin
      if (cap_valid_i[lut]) begin
        cap_code    = LutCodeBits'(lut);
        cap_bank    = cap_bank_i[lut];
        cap_replica = cap_replica_i[lut];
        cap_addr    = cap_addr_i[lut];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sec_backlog_q <= '0;
      ded_backlog_q <= '0;
      ev_sec_q      <= 1'b0;
      ev_ded_q      <= 1'b0;
      cap_found_q   <= 1'b0;
      cap_valid_q   <= 1'b0;
    end else begin
      sec_backlog_q <= drain(sec_pending);
      ded_backlog_q <= drain(ded_pending);
      ev_sec_q      <= sec_pending != '0;
      ev_ded_q      <= ded_pending != '0;
      cap_found_q   <= |cap_valid_i;
      cap_valid_q   <= cap_found_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cap_found_lut_q     <= cap_code;
    cap_found_bank_q    <= cap_bank;
    cap_found_replica_q <= cap_replica;
    cap_found_addr_q    <= cap_addr;
    cap_lut_q           <= cap_found_lut_q;
    cap_bank_q          <= cap_found_bank_q;
    cap_replica_q       <= cap_found_replica_q;
    cap_addr_q          <= cap_found_addr_q;
  end

  // STATUS
  always_comb begin
    lut_status_o             = '0;
    lut_status_o.init_done   = &init_done_i;
    lut_status_o.ev_sec      = ev_sec_q;
    lut_status_o.ev_ded      = ev_ded_q;
    lut_status_o.cap_valid   = cap_valid_q;
    lut_status_o.cap_lut     = cap_lut_q;
    lut_status_o.cap_bank    = cap_bank_q;
    lut_status_o.cap_replica = cap_replica_q;
    lut_status_o.cap_addr    = cap_addr_q;
  end

  // ASSERTIONS
  if (Luts > 2 ** LutCodeBits) begin : gen_code_check
    $error("dtau_lut_status: more LUTs than capture codes");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_valid_q |-> ev_ded_q)
  else $error("dtau_lut_status: capture without an uncorrectable event");

endmodule
