// Frame receiver of one input link, ahead of its elastic buffer.
module dtau_link_rx #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter int unsigned LaneIndex = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  dtau_pkg::dtau_link_t            link_i,
    output dtau_pkg::dtau_link_t            in_o,             // input register, for the link test
    output logic                            in_bc0_o,         // BC0 header in the input register
    output logic                     [31:0] entry_data_o,
    output logic                            entry_valid_o,
    output logic                            entry_sof_o,
    output logic                            entry_trailer_o,
    output dtau_pkg::dtau_rx_class_e        entry_class_o
);

  import dtau_pkg::*;

  localparam int unsigned IndexBits = 4;
  localparam logic [IndexBits-1:0] TrailerIndex = IndexBits'(FrameWords - 1);
  localparam logic [LinkIdBits-1:0] LinkId = LinkIdBits'(LaneIndex);
  localparam logic [WordBits-1:0] CrcInit = '1;
  localparam int unsigned SeedCopies = 4;
  localparam int unsigned SeedBits = WordBits / SeedCopies;

  // INPUT REGISTER
  dtau_link_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q <= link_i;
    end
  end

  assign in_o     = in_q;
  assign in_bc0_o = in_q.valid && in_q.sof && in_q.data[HdrBc0Bit];

  // FRAME TRACKING
  logic                 in_frame_q;
  logic [IndexBits-1:0] next_index_q;  // index of the next word of the open frame
  logic                 id_ok_q;
  logic [ WordBits-1:0] crc_q;
  logic [ WordBits-1:0] crc_next;
  logic                 frame_start;
  logic                 frame_word;
  logic                 trailer;

  assign frame_start = in_q.valid && in_q.sof;
  assign frame_word  = in_q.valid && !in_q.sof && in_frame_q;
  assign trailer     = frame_word && (next_index_q == TrailerIndex);

  // CRC SEED
  // A header restarts the CRC from all ones, so the seed is the register ORed
  // with the start of frame. The start is registered from the pins in four
  // kept copies, each feeding eight bits, because one select net in front of
  // the XOR tree carried the whole word.
  logic [WordBits-1:0] crc_seed;

  for (genvar copy = 0; copy < SeedCopies; copy++) begin : gen_seed
    (* keep *) logic start_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_q <= 1'b0;
      end else begin
        start_q <= link_i.valid && link_i.sof;
      end
    end

    assign crc_seed[copy*SeedBits+:SeedBits] = crc_q[copy*SeedBits+:SeedBits] | {SeedBits{start_q}};
  end

  dtau_crc32 #(
      .Cfg(Cfg)
  ) u_crc (
      .crc_i (crc_seed),
      .data_i(in_q.data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q   <= 1'b0;
      next_index_q <= '0;
      id_ok_q      <= 1'b0;
      crc_q        <= CrcInit;
    end else begin
      in_frame_q <= frame_start || (frame_word && !trailer);
      if (frame_start) begin
        next_index_q <= IndexBits'(1);
        id_ok_q      <= in_q.data[HdrIdLsb+:LinkIdBits] == LinkId;
        crc_q        <= crc_next;
      end else if (frame_word) begin
        next_index_q <= next_index_q + IndexBits'(1);
        crc_q        <= crc_next;
      end
    end
  end

  // TRAILER CLASS
  dtau_rx_class_e trailer_class;

  always_comb begin
    if (in_q.data != ~crc_q) begin
      trailer_class = RxCrc;
    end else if (!id_ok_q) begin
      trailer_class = RxId;
    end else begin
      trailer_class = RxGood;
    end
  end

  // CLASS STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_o   <= 1'b0;
      entry_sof_o     <= 1'b0;
      entry_trailer_o <= 1'b0;
      entry_class_o   <= RxGood;
    end else begin
      entry_valid_o   <= in_q.valid;
      entry_sof_o     <= in_q.sof;
      entry_trailer_o <= trailer;
      entry_class_o   <= trailer ? trailer_class : RxGood;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_data_o <= in_q.data;
  end

  // ASSERTIONS
  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_frame_q |-> (next_index_q >= IndexBits'(1)) && (next_index_q <= TrailerIndex));

  a_trailer_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_trailer_o |-> entry_valid_o && !entry_sof_o);

  a_class_on_trailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !entry_trailer_o |-> entry_class_o == RxGood);

  a_trailer_closes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trailer |=> !in_frame_q);

  a_seed_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      crc_seed == (frame_start ? CrcInit : crc_q));

  // verilator lint_on SYNCASYNCNET

endmodule
