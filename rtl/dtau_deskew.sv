// Elastic buffer, anchor tracking and read pointer of one link lane.
module dtau_deskew #(
    // verilator lint_off UNUSEDPARAM
    // Kept for the common module signature, the buffer is the same in every build.
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            in_bc0_i,      // BC0 header one cycle behind the pins
    input  logic                     [31:0] wr_data_i,
    input  logic                            wr_valid_i,
    input  logic                            wr_sof_i,
    input  logic                            wr_trailer_i,
    input  dtau_pkg::dtau_rx_class_e        wr_class_i,
    input  logic                            load_i,        // read from the anchor this cycle
    output logic                     [31:0] rd_data_o,
    output logic                            rd_valid_o,
    output logic                            rd_sof_o,
    output logic                            rd_trailer_o,
    output dtau_pkg::dtau_rx_class_e        rd_class_o,
    output logic                            in_window_o,
    output logic                            at_anchor_o
);

  import dtau_pkg::*;

  localparam int unsigned BufAddrBits = ElasticAddrBits;
  localparam int unsigned AgeBits = 6;
  localparam logic [AgeBits-1:0] AgeNone = '1;  // no anchor, or older than the window
  // A header is written three cycles after it was on the pins: input
  // register, class stage, buffer write.
  localparam logic [AgeBits-1:0] WriteAge = AgeBits'(3);
  localparam logic [AgeBits-1:0] WindowMin = AgeBits'(AnchorAgeMin);
  localparam logic [AgeBits-1:0] WindowMax = AgeBits'(AnchorAgeMax);

  // BUFFER
  logic           [ElasticDepth-1:0][WordBits-1:0] data_q;
  logic           [ElasticDepth-1:0]               valid_q;
  logic           [ElasticDepth-1:0]               sof_q;
  logic           [ElasticDepth-1:0]               trailer_q;
  dtau_rx_class_e [ElasticDepth-1:0]               class_q;
  logic           [ BufAddrBits-1:0]               wr_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      valid_q   <= '0;
      sof_q     <= '0;
      trailer_q <= '0;
      class_q   <= {ElasticDepth{RxGood}};
    end else begin
      wr_ptr_q            <= wr_ptr_q + BufAddrBits'(1);
      valid_q[wr_ptr_q]   <= wr_valid_i;
      sof_q[wr_ptr_q]     <= wr_sof_i;
      trailer_q[wr_ptr_q] <= wr_trailer_i;
      class_q[wr_ptr_q]   <= wr_class_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q[wr_ptr_q] <= wr_data_i;
  end

  // ANCHOR
  logic                   wr_bc0;
  logic [BufAddrBits-1:0] anchor_q;
  logic [    AgeBits-1:0] age_q;

  assign wr_bc0 = wr_valid_i && wr_sof_i && wr_data_i[HdrBc0Bit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q <= '0;
      age_q    <= AgeNone;
    end else if (wr_bc0) begin
      anchor_q <= wr_ptr_q;
      age_q    <= WriteAge;
    end else if (age_q != AgeNone) begin
      age_q <= age_q + AgeBits'(1);
    end
  end

  // A header still in the receiver is the most recent one, and it is too
  // young for the window, so it masks the older anchor.
  assign in_window_o = !in_bc0_i && !wr_bc0 && (age_q >= WindowMin) && (age_q <= WindowMax);

  // READ PORT
  logic [BufAddrBits-1:0] rd_ptr_q;
  logic [BufAddrBits-1:0] rd_addr;

  assign rd_addr = load_i ? anchor_q : rd_ptr_q;
  assign at_anchor_o = rd_ptr_q == anchor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
    end else begin
      rd_ptr_q <= rd_addr + BufAddrBits'(1);
    end
  end

  assign rd_data_o    = data_q[rd_addr];
  assign rd_valid_o   = valid_q[rd_addr];
  assign rd_sof_o     = sof_q[rd_addr];
  assign rd_trailer_o = trailer_q[rd_addr];
  assign rd_class_o   = class_q[rd_addr];

  // ASSERTIONS
  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  initial begin
    a_window_min : assert (AnchorAgeMin == int'(WriteAge));
    a_window_max : assert (AnchorAgeMax == int'(WriteAge) + ElasticDepth - 1);
  end

  a_write_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> wr_ptr_q == $past(
      wr_ptr_q
  ) + BufAddrBits'(1));

  a_read_advances :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !$past(
      load_i
  ) |-> rd_ptr_q == $past(
      rd_ptr_q
  ) + BufAddrBits'(1));

  a_load_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> in_window_o);

  a_anchor_is_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_window_o |-> valid_q[anchor_q] && sof_q[anchor_q] && data_q[anchor_q][HdrBc0Bit]);
  // verilator lint_on SYNCASYNCNET

endmodule
