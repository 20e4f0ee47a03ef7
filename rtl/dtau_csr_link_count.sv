// Saturating error counters of one link for its LINK_STATUS register.
module dtau_csr_link_count
  import dtau_pkg::*;
  import dtau_csr_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Taken only to keep one parameter list across every unit.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Mask and window events only feed the sticky errors.
    input  dtau_lane_status_t        status_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     clear_i,
    output logic              [31:0] value_o
);

  localparam int unsigned IdCountBits = 4;

  logic [LinkCountBits-1:0] crc_q;
  logic [LinkCountBits-1:0] bx_q;
  logic [LinkCountBits-1:0] framing_q;
  logic [  IdCountBits-1:0] id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
      bx_q <= '0;
      framing_q <= '0;
      id_q <= '0;
    end else begin
      crc_q <= LinkCountBits'(next_count(32'(crc_q), LinkCountBits, status_i.ev_crc, clear_i));
      bx_q <= LinkCountBits'(next_count(32'(bx_q), LinkCountBits, status_i.ev_bx, clear_i));
      framing_q <= LinkCountBits'(next_count(
          32'(framing_q), LinkCountBits, status_i.ev_framing, clear_i
      ));
      id_q <= IdCountBits'(next_count(32'(id_q), IdCountBits, status_i.ev_id, clear_i));
    end
  end

  assign value_o = {id_q, framing_q, bx_q, crc_q, 1'b0, status_i.out_of_window, status_i.state};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------

  // The reset only disables the checks here, it is not sampled by logic.
  // verilator lint_off SYNCASYNCNET

  crc_never_wraps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &crc_q && !clear_i |=> &crc_q);

  clear_with_event_reads_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i && status_i.ev_crc |=> crc_q == LinkCountBits'(1));

  // verilator lint_on SYNCASYNCNET

endmodule
