// Pile-up subtraction between the grid and the row pipeline, three register stages in every build.
module dtau_pileup #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    localparam int unsigned Entries = Cfg.GridCols / 2,
    localparam int unsigned EventBits = $clog2(Entries + 3)
) (
    input logic clk_i,
    // Assertions use the reset in their disable clause, which lint takes for a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Builds without pile-up read only the window valid bit.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic active_bank_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_i,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][dtau_pkg::HoeBits-1:0] hoe_i,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] fg_i,
    input logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] valid_i,
    input logic xing_valid_i,
    input dtau_pkg::dtau_xing_t xing_i,
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_o,
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] raw_et_o,  // before subtraction
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][dtau_pkg::HoeBits-1:0] hoe_o,
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] fg_o,
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] valid_o,
    output logic xing_valid_o,
    output dtau_pkg::dtau_xing_t xing_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input win_req_t win_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output win_rsp_t win_rsp_o,
    output logic init_done_o,
    output logic [EventBits-1:0] sec_count_o,
    output logic [EventBits-1:0] ded_count_o,
    output logic cap_valid_o,
    output logic cap_bank_o,
    output logic [10:0] cap_addr_o
);

  import dtau_pkg::*;

  localparam int unsigned Rows = Cfg.GridRows;
  localparam int unsigned Cols = Cfg.GridCols;
  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned Stages = 3;
  localparam int unsigned DiffBits = (EtBits > PileupBits) ? EtBits : PileupBits;

  // CROSSING PIPELINE
  logic       [ Stages-1:0]                 xing_valid_q;
  dtau_xing_t [ Stages-1:0]                 xing_q;
  dtau_xing_t                               xing_looked;

  // LOOKUP RESULT
  logic                                     lookup_valid;
  logic       [Entries-1:0][PileupBits-1:0] lookup_data;
  logic       [Entries-1:0]                 lookup_sec;
  logic       [Entries-1:0]                 lookup_ded;
  logic       [Entries-1:0][PileupBits-1:0] pileup_q;  // values of the crossing being subtracted

  if (Cfg.HasPileup) begin : gen_lut
    dtau_pileup_lut #(
        .Cfg      (Cfg),
        .win_req_t(win_req_t),
        .win_rsp_t(win_rsp_t)
    ) u_lut (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .active_bank_i (active_bank_i),
        .lookup_valid_i(xing_valid_i && xing_i.tag.lut_ready),
        .lookup_bank_i (xing_i.tag.bank),
        .lookup_bin_i  (xing_i.ntt_comp),
        .lookup_valid_o(lookup_valid),
        .lookup_data_o (lookup_data),
        .lookup_sec_o  (lookup_sec),
        .lookup_ded_o  (lookup_ded),
        .win_req_i     (win_req_i),
        .win_rsp_o     (win_rsp_o),
        .init_done_o   (init_done_o),
        .sec_count_o   (sec_count_o),
        .ded_count_o   (ded_count_o),
        .cap_valid_o   (cap_valid_o),
        .cap_bank_o    (cap_bank_o),
        .cap_addr_o    (cap_addr_o)
    );
  end else begin : gen_no_lut
    // The register block refuses the pile-up windows in this build, the
    // error answer only keeps a stray request from hanging the bus.
    assign lookup_valid = 1'b0;
    assign lookup_data  = '0;
    assign lookup_sec   = '0;
    assign lookup_ded   = '0;
    assign init_done_o  = 1'b1;
    assign sec_count_o  = '0;
    assign ded_count_o  = '0;
    assign cap_valid_o  = 1'b0;
    assign cap_bank_o   = 1'b0;
    assign cap_addr_o   = '0;

    always_comb begin
      win_rsp_o       = '0;
      win_rsp_o.done  = win_req_i.valid;
      win_rsp_o.error = 1'b1;
    end
  end

  // A crossing without LUT ready makes no lookup and subtracts nothing.
  always_comb begin
    xing_looked        = xing_q[0];
    xing_looked.pu_sec = lookup_valid && (|lookup_sec);
    xing_looked.pu_ded = lookup_valid && (|lookup_ded);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xing_valid_q <= '0;
      xing_q       <= '0;
      pileup_q     <= '0;
    end else begin
      xing_valid_q <= {xing_valid_q[Stages-2:0], xing_valid_i};
      if (xing_valid_i) begin
        xing_q[0]        <= xing_i;
        xing_q[0].pu_sec <= 1'b0;
        xing_q[0].pu_ded <= 1'b0;
      end
      if (xing_valid_q[0]) begin
        xing_q[1] <= xing_looked;
        pileup_q  <= lookup_valid ? lookup_data : '0;
      end
      if (xing_valid_q[1]) begin
        xing_q[2] <= xing_q[1];
      end
    end
  end

  assign xing_valid_o = xing_valid_q[Stages-1];
  assign xing_o       = xing_q[Stages-1];

  // TOWER PIPELINE
  // Two plain stages line the towers up with the values of their crossing.
  // H/E and fine grain are not subtracted and take all three stages as they are.
  logic [Stages-2:0][Rows-1:0][  Cols-1:0][ EtBits-1:0] et_q;
  logic [Stages-1:0][Rows-1:0][  Cols-1:0]              valid_q;
  logic [Stages-1:0][Rows-1:0][  Cols-1:0][HoeBits-1:0] hoe_q;
  logic [Stages-1:0][Rows-1:0][  Cols-1:0]              fg_q;
  logic [  Rows-1:0][Cols-1:0][EtBits-1:0]              et_next;
  logic [  Rows-1:0][Cols-1:0][EtBits-1:0]              et_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    et_q     <= {et_q[Stages-3:0], et_i};
    et_out_q <= et_next;
    hoe_q    <= {hoe_q[Stages-2:0], hoe_i};
    fg_q     <= {fg_q[Stages-2:0], fg_i};
  end

  // SUBTRACTION
  // Invalid towers arrive as 0 and stay 0. The towers before subtraction take
  // a last stage of their own beside et_o, except where nothing is subtracted.
  for (genvar col = 0; col < Cols; col++) begin : gen_col
    localparam int unsigned Bin = ieta_bin(Cfg, col);

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      if (Cfg.HasPileup) begin : gen_subtract
        logic [DiffBits-1:0] tower;
        logic [DiffBits-1:0] pileup;

        assign tower = DiffBits'(et_q[Stages-2][row][col]);
        assign pileup = DiffBits'(pileup_q[Bin]);
        assign et_next[row][col] = (tower > pileup) ? EtBits'(tower - pileup) : '0;
      end else begin : gen_pass
        assign et_next[row][col] = et_q[Stages-2][row][col];
      end
    end
  end

  if (Cfg.HasPileup) begin : gen_raw
    logic [Rows-1:0][Cols-1:0][EtBits-1:0] raw_out_q;

    always_ff @(posedge clk_i) begin
      raw_out_q <= et_q[Stages-2];
    end

    assign raw_et_o = raw_out_q;
  end else begin : gen_no_raw
    assign raw_et_o = et_out_q;
  end

  assign et_o    = et_out_q;
  assign hoe_o   = hoe_q[Stages-1];
  assign fg_o    = fg_q[Stages-1];
  assign valid_o = valid_q[Stages-1];

  // ASSERTIONS
  if (Cfg.HasPileup) begin : gen_lut_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     xing_valid_q[0] |-> lookup_valid == xing_q[0].tag.lut_ready)
    else $error("dtau_pileup: lookup result out of its slot");
  end else begin : gen_plain_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) pileup_q == '0)
    else $error("dtau_pileup: pile-up value in a build without it");
  end

endmodule
