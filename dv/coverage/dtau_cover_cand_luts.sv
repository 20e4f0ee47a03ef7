// Cover points of the four LUTs of the candidate path, each LUT on its own.
module dtau_cover_cand_luts #(
    parameter  int unsigned CalPorts = 4,
    localparam int unsigned Banks    = 2,
    localparam int unsigned EgPorts  = 2
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              active_bank_i,
    input logic [CalPorts-1:0]               cal_read_valid_i,
    input logic [CalPorts-1:0]               cal_read_cand_i,
    input logic [CalPorts-1:0]               cal_read_init_i,
    input logic [CalPorts-1:0]               cal_read_bank_i,
    input logic [   Banks-1:0][CalPorts-1:0] cal_word_sec_i,
    input logic [   Banks-1:0][CalPorts-1:0] cal_word_ded_i,
    input logic [   Banks-1:0]               cal_scrub_check_i,
    input logic [ EgPorts-1:0]               iso_read_valid_i,
    input logic [ EgPorts-1:0]               iso_read_cand_i,
    input logic [ EgPorts-1:0]               iso_read_init_i,
    input logic [ EgPorts-1:0]               iso_read_bank_i,
    input logic [   Banks-1:0][ EgPorts-1:0] iso_word_sec_i,
    input logic [   Banks-1:0][ EgPorts-1:0] iso_word_ded_i,
    input logic [   Banks-1:0]               iso_scrub_check_i,
    input logic [ EgPorts-1:0]               shape_read_valid_i,
    input logic [ EgPorts-1:0]               shape_read_cand_i,
    input logic [ EgPorts-1:0]               shape_read_init_i,
    input logic [ EgPorts-1:0]               shape_read_bank_i,
    input logic [   Banks-1:0][ EgPorts-1:0] shape_word_sec_i,
    input logic [   Banks-1:0][ EgPorts-1:0] shape_word_ded_i,
    input logic [   Banks-1:0]               shape_scrub_check_i,
    input logic [ EgPorts-1:0]               hoe_read_valid_i,
    input logic [ EgPorts-1:0]               hoe_read_cand_i,
    input logic [ EgPorts-1:0]               hoe_read_init_i,
    input logic [ EgPorts-1:0]               hoe_read_bank_i,
    input logic [   Banks-1:0][ EgPorts-1:0] hoe_word_sec_i,
    input logic [   Banks-1:0][ EgPorts-1:0] hoe_word_ded_i,
    input logic [   Banks-1:0]               hoe_scrub_check_i,
    input logic [ EgPorts-1:0]               eg_lookup_valid_i,    // requests to both e/gamma LUTs
    input logic [ EgPorts-1:0]               eg_lookup_bank_i,
    input logic [ EgPorts-1:0]               eg_lookup_cand_i
);

  // EVENTS PER LUT
  logic cal_lookup_sec;
  logic cal_lookup_ded;
  logic cal_scrub_sec_active;
  logic cal_scrub_sec_shadow;
  logic cal_scrub_ded;
  logic iso_lookup_sec;
  logic iso_lookup_ded;
  logic iso_scrub_sec_active;
  logic iso_scrub_sec_shadow;
  logic iso_scrub_ded;
  logic shape_lookup_sec;
  logic shape_lookup_ded;
  logic shape_scrub_sec_active;
  logic shape_scrub_sec_shadow;
  logic shape_scrub_ded;
  logic hoe_lookup_sec;
  logic hoe_lookup_ded;
  logic hoe_scrub_sec_active;
  logic hoe_scrub_sec_shadow;
  logic hoe_scrub_ded;

  dtau_cover_lut_events #(
      .Ports(CalPorts)
  ) u_cal_events (
      .active_bank_i     (active_bank_i),
      .read_valid_i      (cal_read_valid_i),
      .read_cand_i       (cal_read_cand_i),
      .read_init_i       (cal_read_init_i),
      .read_bank_i       (cal_read_bank_i),
      .word_sec_i        (cal_word_sec_i),
      .word_ded_i        (cal_word_ded_i),
      .scrub_check_i     (cal_scrub_check_i),
      .lookup_sec_o      (cal_lookup_sec),
      .lookup_ded_o      (cal_lookup_ded),
      .scrub_sec_active_o(cal_scrub_sec_active),
      .scrub_sec_shadow_o(cal_scrub_sec_shadow),
      .scrub_ded_o       (cal_scrub_ded)
  );

  dtau_cover_lut_events #(
      .Ports(EgPorts)
  ) u_iso_events (
      .active_bank_i     (active_bank_i),
      .read_valid_i      (iso_read_valid_i),
      .read_cand_i       (iso_read_cand_i),
      .read_init_i       (iso_read_init_i),
      .read_bank_i       (iso_read_bank_i),
      .word_sec_i        (iso_word_sec_i),
      .word_ded_i        (iso_word_ded_i),
      .scrub_check_i     (iso_scrub_check_i),
      .lookup_sec_o      (iso_lookup_sec),
      .lookup_ded_o      (iso_lookup_ded),
      .scrub_sec_active_o(iso_scrub_sec_active),
      .scrub_sec_shadow_o(iso_scrub_sec_shadow),
      .scrub_ded_o       (iso_scrub_ded)
  );

  dtau_cover_lut_events #(
      .Ports(EgPorts)
  ) u_shape_events (
      .active_bank_i     (active_bank_i),
      .read_valid_i      (shape_read_valid_i),
      .read_cand_i       (shape_read_cand_i),
      .read_init_i       (shape_read_init_i),
      .read_bank_i       (shape_read_bank_i),
      .word_sec_i        (shape_word_sec_i),
      .word_ded_i        (shape_word_ded_i),
      .scrub_check_i     (shape_scrub_check_i),
      .lookup_sec_o      (shape_lookup_sec),
      .lookup_ded_o      (shape_lookup_ded),
      .scrub_sec_active_o(shape_scrub_sec_active),
      .scrub_sec_shadow_o(shape_scrub_sec_shadow),
      .scrub_ded_o       (shape_scrub_ded)
  );

  dtau_cover_lut_events #(
      .Ports(EgPorts)
  ) u_hoe_events (
      .active_bank_i     (active_bank_i),
      .read_valid_i      (hoe_read_valid_i),
      .read_cand_i       (hoe_read_cand_i),
      .read_init_i       (hoe_read_init_i),
      .read_bank_i       (hoe_read_bank_i),
      .word_sec_i        (hoe_word_sec_i),
      .word_ded_i        (hoe_word_ded_i),
      .scrub_check_i     (hoe_scrub_check_i),
      .lookup_sec_o      (hoe_lookup_sec),
      .lookup_ded_o      (hoe_lookup_ded),
      .scrub_sec_active_o(hoe_scrub_sec_active),
      .scrub_sec_shadow_o(hoe_scrub_sec_shadow),
      .scrub_ded_o       (hoe_scrub_ded)
  );

  // BANK SWAP UNDER E/GAMMA TRAFFIC
  // Pair 0 of a crossing holds rank 0, so a crossing with any e/gamma
  // candidate shows one there.
  logic eg_seen_q;
  logic eg_bank_q;
  logic eg_swap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_seen_q <= 1'b0;
      eg_bank_q <= 1'b0;
    end else if (eg_lookup_valid_i[0]) begin
      eg_seen_q <= 1'b1;
      eg_bank_q <= eg_lookup_bank_i[0];
    end
  end

  assign eg_swap = eg_lookup_valid_i[0] && eg_seen_q && eg_lookup_bank_i[0] != eg_bank_q &&
      eg_lookup_cand_i[0];

  // CALIBRATION LUT
  c_cal_lookup_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cal_lookup_sec);

  c_cal_lookup_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cal_lookup_ded);

  c_cal_scrub_sec_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cal_scrub_sec_active);

  c_cal_scrub_sec_shadow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cal_scrub_sec_shadow);

  c_cal_scrub_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cal_scrub_ded);

  // ISOLATION LUT
  c_iso_lookup_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iso_lookup_sec);

  c_iso_lookup_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iso_lookup_ded);

  c_iso_scrub_sec_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iso_scrub_sec_active);

  c_iso_scrub_sec_shadow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iso_scrub_sec_shadow);

  c_iso_scrub_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iso_scrub_ded);

  // SHOWER-SHAPE LUT
  c_shape_lookup_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shape_lookup_sec);

  c_shape_lookup_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shape_lookup_ded);

  c_shape_scrub_sec_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shape_scrub_sec_active);

  c_shape_scrub_sec_shadow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shape_scrub_sec_shadow);

  c_shape_scrub_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shape_scrub_ded);

  // H/E LUT
  c_hoe_lookup_sec :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hoe_lookup_sec);

  c_hoe_lookup_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hoe_lookup_ded);

  c_hoe_scrub_sec_active :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hoe_scrub_sec_active);

  c_hoe_scrub_sec_shadow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hoe_scrub_sec_shadow);

  c_hoe_scrub_ded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hoe_scrub_ded);

  // COMMIT
  c_eg_bank_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eg_swap);

endmodule
