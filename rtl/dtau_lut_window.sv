// Register window of a two-bank SECDED LUT, one access at a time.
module dtau_lut_window #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    parameter int unsigned Width = 10,
    parameter int unsigned Words = 1024,  // words in one group
    parameter int unsigned Groups = 1,
    parameter int unsigned IndexBits = $clog2(Words),  // word field of the window address
    parameter int unsigned WaitMax = 15,  // cycles a request may wait once init is done
    localparam int unsigned Banks = 2,
    localparam int unsigned CheckBits = $clog2(Width + $clog2(Width + 1) + 1),
    localparam int unsigned CodeBits = Width + CheckBits + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic active_bank_i,
    input logic [Banks-1:0] bank_busy_i,  // lookup or second cycle of a scrub pair
    input win_req_t win_req_i,
    output win_rsp_t win_rsp_o,
    output logic issue_o,  // access reaches the bank this cycle
    output logic bank_o,
    output logic [CodeBits-1:0] code_o,  // write data with its check bits
    input logic [Banks-1:0][Width-1:0] read_data_i,  // corrected, the cycle after a read issue
    input logic [Banks-1:0] read_ded_i
);

  localparam int unsigned Span = Groups << IndexBits;

  typedef enum logic [1:0] {
    WinIdle,
    WinRead,
    WinAck
  } win_state_e;

  // REQUEST DECODE
  // Writes always go to the shadow bank. Reads pick the shadow or the active
  // bank with the request's active bit.
  win_state_e                 win_state_q;
  logic       [IndexBits-1:0] win_index;
  logic                       win_bad;
  logic                       win_take;
  logic                       win_bank;
  logic                       win_issue;

  assign win_index = win_req_i.addr[IndexBits-1:0];
  assign win_bad = (32'(win_req_i.addr) >= Span) || (32'(win_index) >= Words) ||
      (win_req_i.write && win_req_i.active);
  assign win_take = (win_state_q == WinIdle) && win_req_i.valid && init_done_i;
  assign win_bank = win_req_i.active ? active_bank_i : !active_bank_i;
  assign win_issue = win_take && !win_bad && !bank_busy_i[win_bank];

  assign issue_o = win_issue;
  assign bank_o = win_bank;

  dtau_secded_enc #(
      .Cfg     (Cfg),
      .DataBits(Width)
  ) u_enc (
      .data_i(win_req_i.wdata[Width-1:0]),
      .code_o(code_o)
  );

  // ACCESS STATE
  // A read returns the corrected word, or an error with data 0 when the word
  // is uncorrectable.
  win_state_e        win_state_d;
  logic              win_bank_q;
  logic              rsp_done_q;
  logic              rsp_error_q;
  logic       [31:0] rsp_rdata_q;

  always_comb begin
    win_state_d = win_state_q;
    unique case (win_state_q)
      WinIdle: begin
        if (win_take && win_bad) begin
          win_state_d = WinAck;
        end else if (win_issue) begin
          win_state_d = win_req_i.write ? WinAck : WinRead;
        end
      end
      WinRead: win_state_d = WinAck;
      WinAck:  win_state_d = WinIdle;
      default: win_state_d = WinIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_state_q <= WinIdle;
      win_bank_q  <= 1'b0;
      rsp_done_q  <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      win_state_q <= win_state_d;
      rsp_done_q  <= (win_state_d == WinAck);
      if (win_state_q == WinIdle && win_take && win_bad) begin
        rsp_error_q <= 1'b1;
        rsp_rdata_q <= '0;
      end else if (win_state_q == WinIdle && win_issue) begin
        win_bank_q  <= win_bank;
        rsp_error_q <= 1'b0;
        rsp_rdata_q <= '0;
      end else if (win_state_q == WinRead) begin
        rsp_error_q <= read_ded_i[win_bank_q];
        rsp_rdata_q <= read_ded_i[win_bank_q] ? '0 : 32'(read_data_i[win_bank_q]);
      end
    end
  end

  always_comb begin
    win_rsp_o       = '0;
    win_rsp_o.done  = rsp_done_q;
    win_rsp_o.error = rsp_error_q;
    win_rsp_o.rdata = rsp_rdata_q;
  end

  // ASSERTIONS
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_done_q |-> win_req_i.valid)
  else $error("dtau_lut_window: response without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   win_req_i.valid && !rsp_done_q |=> win_req_i.valid && $stable(
      {win_req_i.write, win_req_i.active, win_req_i.addr, win_req_i.wdata}
  ))
  else $error("dtau_lut_window: request changed before done");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_done_q |=> !rsp_done_q)
  else $error("dtau_lut_window: done longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   init_done_i && win_req_i.valid |-> ##[0:WaitMax] rsp_done_q)
  else $error("dtau_lut_window: access waited too long");

  assert property (@(posedge clk_i) disable iff (!rst_ni) win_issue |-> init_done_i)
  else $error("dtau_lut_window: access during init");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   win_issue |=> win_state_q != WinIdle && !win_issue)
  else $error("dtau_lut_window: second access in flight");

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bank_busy_i[bank] && win_issue |-> win_bank != 1'(bank))
    else $error("dtau_lut_window: access met a lookup or split a scrub pair in bank %0d", bank);
  end

  if ($bits(win_req_i.wdata) < Width) begin : gen_width_check
    $error("dtau_lut_window: window data narrower than the word");
  end

endmodule
