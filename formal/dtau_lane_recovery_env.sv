module dtau_lane_recovery_env #(
    parameter int unsigned OrbitLen  = 16,
    parameter int unsigned MaxGood   = 1,  // latest crossing the good frames may start from
    parameter int unsigned FirstRelease = 36
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  dtau_pkg::dtau_link_t noise_i,        // link before the good frames
    input  logic [ 7:0]          good_from_i,    // crossing g
    input  logic [ 5:0]          age_i,          // anchor age A of the good frames
    output dtau_pkg::dtau_rel_t  rel_o,
    output dtau_pkg::dtau_link_t link_o,
    input  logic                 col_valid_i,
    input  logic                 col_valid_strobe_i
);

  import dtau_pkg::*;

  localparam int unsigned CountBits = 10;
  localparam int unsigned BxCountBits = $clog2(OrbitLen);
  localparam logic [31:0] Poly = 32'hEDB8_8320;

  // FREE BUT FIXED CHOICES
  logic [7:0] good_from_q;
  logic [5:0] age_q;
  logic       started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    good_from_q <= good_from_i;
    age_q       <= age_i;
  end

  always_comb begin
    if (started_q) begin
      choice_fixed : assume (good_from_i == good_from_q && age_i == age_q);
    end
    good_from_bound : assume (32'(good_from_i) <= MaxGood);
    age_in_window : assume (age_i >= AnchorAgeMin && age_i <= AnchorAgeMax);
  end

  // CYCLE COUNT SINCE RESET
  logic [CountBits-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // RELEASE TIMELINE
  logic [CountBits-1:0] since_release;
  logic [3:0]           phase;
  logic [CountBits-1:0] crossing;

  assign since_release = cycle_q - CountBits'(FirstRelease);
  assign phase = 4'(since_release % CyclesPerBx);
  assign crossing = since_release / CyclesPerBx;

  always_comb begin
    rel_o = '0;
    rel_o.active = cycle_q >= CountBits'(FirstRelease);
    rel_o.start = rel_o.active && phase == '0;
    rel_o.phase = rel_o.active ? phase : '0;
    rel_o.tag.bx = BxBits'(crossing % OrbitLen);
    rel_o.tag.bc0 = crossing % OrbitLen == 0;
  end

  // GOOD FRAMES
  // Frame k of the link starts A cycles ahead of the release of crossing k.
  logic [CountBits-1:0] since_stream;
  logic [CountBits-1:0] frame;
  logic [3:0]           word;
  logic                 good;
  logic [31:0]          header;
  logic [31:0]          data;
  logic [31:0]          crc_q;
  logic [31:0]          crc_next;

  assign since_stream = cycle_q + CountBits'(age_q) - CountBits'(FirstRelease);
  assign frame = since_stream / CyclesPerBx;
  assign word = 4'(since_stream % CyclesPerBx);
  assign good = cycle_q + CountBits'(age_q) >= CountBits'(FirstRelease)
      && frame >= CountBits'(good_from_q);

  always_comb begin
    header = '0;
    header[HdrBxLsb+:BxBits] = BxBits'(frame % OrbitLen);
    header[HdrBc0Bit] = frame % OrbitLen == 0;
    data = (word == '0) ? header : (word == 4'(FrameWords - 1)) ? ~crc_q : '0;
    crc_next = (word == '0) ? '1 : crc_q;
    for (int i = 0; i < 32; i++) begin
      crc_next = (crc_next >> 1) ^ ((crc_next[0] ^ data[i]) ? Poly : 32'h0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '1;
    end else begin
      crc_q <= crc_next;
    end
  end

  always_comb begin
    if (good) begin
      link_o.data  = data;
      link_o.valid = 1'b1;
      link_o.sof   = word == '0;
    end else begin
      link_o = noise_i;
    end
  end

  // RECOVERY BOUND
  logic [CountBits-1:0] strobe_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_count_q <= '0;
    end else if (col_valid_strobe_i) begin
      strobe_count_q <= strobe_count_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && col_valid_strobe_i
        && strobe_count_q >= CountBits'(good_from_q) + CountBits'(OrbitLen + 8)) begin
      valid_after_recovery : assert (col_valid_i);
    end
  end

endmodule
