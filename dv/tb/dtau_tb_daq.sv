module dtau_tb_daq
  import dtau_pkg::*;
  import dtau_tb_crc_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        armed_i,
  input  int          cycle_i,
  input  dtau_daq_t   daq_i,
  input  logic        ready_i,
  input  logic        busy_i,
  output int unsigned failures_o
);

  // ---------------------------------------------------------------------------
  // FRAGMENT STATE
  // ---------------------------------------------------------------------------

  logic               taken;
  logic               in_fragment;  // a header was taken and the last word not yet
  int unsigned        words;  // words of the fragment taken so far
  logic        [31:0] crc;  // CRC register of those words, before the final inversion
  logic        [31:0] previous;  // word taken before, the trailer when the last word is taken

  assign taken = daq_i.valid && ready_i;

  initial failures_o = 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_fragment <= 1'b0;
      words       <= 0;
      crc         <= '1;
      previous    <= '0;
    end else if (taken === 1'b1) begin
      in_fragment <= !daq_i.eof;
      words       <= daq_i.eof ? 0 : (daq_i.sof ? 1 : words + 1);
      crc         <= daq_i.eof ? '1 : crc_step(daq_i.sof ? '1 : crc, daq_i.data);
      previous    <= daq_i.data;
    end
  end

  function automatic void fail(string name);
    failures_o++;
    $display("ASSERTION %s failed at cycle %0d", name, $sampled(cycle_i));
  endfunction

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------

  a_daq_reset :
  assert property (@(posedge clk_i) disable iff (!armed_i) !rst_ni |-> !daq_i.valid && busy_i)
  else fail("daq_reset");

  a_daq_release :
  assert property (@(posedge clk_i) disable iff (!armed_i)
      $rose(rst_ni) |-> !daq_i.valid && busy_i ##1 !daq_i.valid && busy_i)
  else fail("daq_release");

  // ---------------------------------------------------------------------------
  // HANDSHAKE
  // ---------------------------------------------------------------------------

  a_daq_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      !$isunknown(daq_i.valid) && !$isunknown(busy_i) &&
      (daq_i.valid -> !$isunknown({daq_i.data, daq_i.sof, daq_i.eof})))
  else fail("daq_known");

  a_daq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      daq_i.valid && !ready_i |=>
      daq_i.valid && $stable(daq_i.data) && $stable(daq_i.sof) && $stable(daq_i.eof))
  else fail("daq_hold");

  a_daq_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i) in_fragment |-> daq_i.valid)
  else fail("daq_no_gap");

  a_daq_sof_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      daq_i.valid |-> daq_i.sof == !in_fragment)
  else fail("daq_sof_first");

  a_daq_eof_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      daq_i.valid && daq_i.eof |-> in_fragment)
  else fail("daq_eof_inside");

  // ---------------------------------------------------------------------------
  // FRAGMENT FORMAT
  // ---------------------------------------------------------------------------

  a_daq_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      taken && daq_i.sof |-> daq_i.data[31:22] == {FragmentMarker, 2'b00})
  else fail("daq_marker");

  // The trailer gives the word count, and the fragment must end right after it. Bits
  // [31:24] hold the output test bits, which a fragment without data leaves at zero.
  a_daq_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      taken && daq_i.eof |->
      (words + 1 == FragmentWords || words + 1 == HeaderOnlyWords) &&
      previous[15:0] == words + 1 && previous[23:18] == '0 &&
      (words + 1 == FragmentWords || previous[31:24] == '0))
  else fail("daq_length");

  a_daq_crc :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_i)
      taken && daq_i.eof |-> daq_i.data == ~crc)
  else fail("daq_crc");

endmodule
