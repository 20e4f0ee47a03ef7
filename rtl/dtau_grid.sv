// Double-buffered tower grid with validity gating and nTT.
module dtau_grid #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The phase is not needed, the lanes pace the fill.
    input dtau_pkg::dtau_rel_t rel_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [Cfg.NumLinks-1:0][31:0] word_i,
    input logic word_valid_i,
    input logic [2:0] word_index_i,
    input logic [Cfg.NumLinks-1:0] col_valid_i,
    input logic col_valid_strobe_i,
    input logic playback_i,  // spy decision, read in the release cycle
    input logic [1:0][8:0] ntt_thr_i,
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][Cfg.EtBits-1:0] et_o,
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0][dtau_pkg::HoeBits-1:0] hoe_o,
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] fg_o,
    output logic [Cfg.GridRows-1:0][Cfg.GridCols-1:0] valid_o,
    output logic xing_valid_o,
    output dtau_pkg::dtau_xing_t xing_o
);

  import dtau_pkg::*;

  localparam int unsigned Rows = Cfg.GridRows;
  localparam int unsigned Cols = Cfg.GridCols;
  localparam int unsigned Links = Cfg.NumLinks;
  localparam int unsigned EtBits = Cfg.EtBits;
  localparam int unsigned TowersPerLink = towers_per_link(Cfg);
  localparam int unsigned CoreRowFirst = Cfg.HaloRows;
  localparam int unsigned CoreRowLast = Rows - Cfg.HaloRows - 1;
  localparam int unsigned CoreColFirst = Cfg.HaloCols;
  localparam int unsigned CoreCols = core_cols(Cfg);
  localparam int unsigned CountBits = $clog2(Rows + 1);
  localparam int unsigned GroupCols = 8;
  localparam int unsigned Groups = (CoreCols + GroupCols - 1) / GroupCols;
  localparam int unsigned GroupBits = $clog2(GroupCols * Rows + 1);
  localparam logic [NttBits-1:0] CompMax = NttBits'((1 << CompNttBits) - 1);
  localparam int unsigned HoeLsb = 9;  // tower slot fields
  localparam int unsigned FineGrainBit = 12;

  // The grid shows a crossing at R + 13, and the three stages of dtau_pileup
  // bring it to the row pipeline at R + GridPresent. Rows 2k and 2k + 1 must
  // reach the row pipeline until R + 22 + k. A buffer is selected four stages
  // ahead of GridPresent, so a write to row pair k may come no earlier than
  // RowHold + k cycles after that.
  localparam int unsigned RowHoldEnd = 22;
  localparam int unsigned RowHold = RowHoldEnd - GridPresent;
  localparam int unsigned SinceBits = 5;

  // TOWER MAPPING
  function automatic int unsigned tower_link(int unsigned row, int unsigned col);
    return (col * Rows + row) / TowersPerLink;
  endfunction

  function automatic int unsigned tower_slot(int unsigned row, int unsigned col);
    return (col * Rows + row) % TowersPerLink;
  endfunction

  // FILL SIDE
  logic      fill_q;  // buffer of the crossing being released
  dtau_tag_t fill_tag_q;
  logic      done_buffer_q;
  logic      select_load_q;

  // Fill and read both start on buffer 1, so the first crossing fills buffer 0
  // while nothing is shown.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q        <= 1'b1;
      fill_tag_q    <= '0;
      done_buffer_q <= 1'b0;
      select_load_q <= 1'b0;
    end else begin
      if (rel_i.active && rel_i.start) begin
        fill_q              <= !fill_q;
        fill_tag_q          <= rel_i.tag;
        fill_tag_q.playback <= playback_i;
      end
      select_load_q <= col_valid_strobe_i;
      if (col_valid_strobe_i) begin
        done_buffer_q <= fill_q;
      end
    end
  end

  // TOWER BUFFERS
  typedef struct packed {
    logic               fg;
    logic [HoeBits-1:0] hoe;
    logic [EtBits-1:0]  et;
  } tower_t;

  logic   [     1:0][Links-1:0]             link_valid_q;
  logic   [Rows-1:0][ Cols-1:0][EtBits-1:0] et_in;
  logic   [Rows-1:0][ Cols-1:0]             et_write;
  logic                                     select_q;  // buffer on the read port
  tower_t [Rows-1:0][ Cols-1:0]             tower_gated;
  logic   [Rows-1:0][ Cols-1:0]             valid_gated;

  for (genvar row = 0; row < Rows; row++) begin : g_row
    for (genvar col = 0; col < Cols; col++) begin : g_col
      localparam int unsigned Link = tower_link(row, col);
      localparam int unsigned Slot = tower_slot(row, col);

      localparam int unsigned SlotLsb = (Slot % 2) * TowerBits;

      tower_t       tower_in;
      tower_t [1:0] tower_q;

      assign tower_in.et = word_i[Link][SlotLsb+:EtBits];
      assign tower_in.hoe = word_i[Link][SlotLsb+HoeLsb+:HoeBits];
      assign tower_in.fg = word_i[Link][SlotLsb+FineGrainBit];
      assign et_in[row][col] = tower_in.et;
      assign et_write[row][col] = word_valid_i && (word_index_i == 3'(Slot / 2));

      always_ff @(posedge clk_i) begin
        if (et_write[row][col]) begin
          tower_q[fill_q] <= tower_in;
        end
      end

      // Gated read, so every reader sees an invalid tower as ET 0, H/E 0 and
      // fine grain 0
      assign valid_gated[row][col] = link_valid_q[select_q][Link];
      assign tower_gated[row][col] = valid_gated[row][col] ? tower_q[select_q] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= '0;
    end else if (col_valid_strobe_i) begin
      link_valid_q[fill_q] <= col_valid_i;
    end
  end

  // NTT COUNT PER COLUMN
  logic [ ThrBits-1:0]                threshold;
  logic [CoreCols-1:0][CountBits-1:0] count_q;
  logic [CoreCols-1:0][CountBits-1:0] count_add;

  assign threshold = ntt_thr_i[fill_tag_q.bank];

  always_comb begin
    for (int j = 0; j < CoreCols; j++) begin
      count_add[j] = '0;
      for (int row = CoreRowFirst; row <= CoreRowLast; row++) begin
        if (et_write[row][CoreColFirst+j]
            && (ThrBits'(et_in[row][CoreColFirst+j]) > threshold)) begin
          count_add[j] = count_add[j] + CountBits'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (word_valid_i) begin
      for (int j = 0; j < CoreCols; j++) begin
        count_q[j] <= (word_index_i == '0) ? count_add[j] : count_q[j] + count_add[j];
      end
    end
  end

  // NTT SUM OVER VALID COLUMNS
  logic      [ Groups-1:0][GroupBits-1:0] group_sum;
  logic      [ Groups-1:0][GroupBits-1:0] group_q;
  logic                                   group_valid_q;
  dtau_tag_t                              group_tag_q;
  logic      [  Links-1:0]                group_links_q;
  logic      [NttBits-1:0]                ntt_sum;
  logic      [NttBits-1:0]                ntt_q;
  logic                                   ntt_valid_q;
  dtau_tag_t                              ntt_tag_q;
  logic      [  Links-1:0]                ntt_links_q;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_sum[g] = '0;
      for (int j = g * GroupCols; j < (g + 1) * GroupCols && j < CoreCols; j++) begin
        if (col_valid_i[tower_link(0, CoreColFirst+j)]) begin
          group_sum[g] = group_sum[g] + GroupBits'(count_q[j]);
        end
      end
    end
    ntt_sum = '0;
    for (int g = 0; g < Groups; g++) begin
      ntt_sum = ntt_sum + NttBits'(group_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_tag_q   <= '0;
      group_links_q <= '0;
      group_q       <= '0;
      ntt_valid_q   <= 1'b0;
      ntt_tag_q     <= '0;
      ntt_links_q   <= '0;
      ntt_q         <= '0;
    end else begin
      group_valid_q <= col_valid_strobe_i;
      ntt_valid_q   <= group_valid_q;
      if (col_valid_strobe_i) begin
        group_q       <= group_sum;
        group_tag_q   <= fill_tag_q;
        group_links_q <= col_valid_i;
      end
      if (group_valid_q) begin
        ntt_q       <= ntt_sum;
        ntt_tag_q   <= group_tag_q;
        ntt_links_q <= group_links_q;
      end
    end
  end

  // CROSSING SUMMARY
  dtau_xing_t               xing;
  logic                     xing_valid_q;
  dtau_xing_t               xing_q;
  logic       [NttBits-1:0] ntt_shifted;

  assign ntt_shifted = ntt_q >> Cfg.NttShift;

  always_comb begin
    xing            = '0;
    xing.tag        = ntt_tag_q;
    xing.ntt        = ntt_q;
    xing.ntt_comp   = CompNttBits'((ntt_shifted > CompMax) ? CompMax : ntt_shifted);
    xing.link_valid = MaxLinks'(ntt_links_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xing_valid_q <= 1'b0;
      xing_q       <= '0;
    end else begin
      xing_valid_q <= ntt_valid_q;
      if (ntt_valid_q) begin
        xing_q <= xing;
      end
    end
  end

  assign xing_valid_o = xing_valid_q;
  assign xing_o       = xing_q;

  // READ REGISTER
  tower_t [Rows-1:0][Cols-1:0] tower_read_q;
  logic   [Rows-1:0][Cols-1:0] valid_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= 1'b1;
    end else if (select_load_q) begin
      select_q <= done_buffer_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_read_q <= '0;
    end else begin
      valid_read_q <= valid_gated;
    end
  end

  always_ff @(posedge clk_i) begin
    tower_read_q <= tower_gated;
  end

  for (genvar row = 0; row < Rows; row++) begin : g_out_row
    for (genvar col = 0; col < Cols; col++) begin : g_out_col
      assign et_o[row][col]  = tower_read_q[row][col].et;
      assign hoe_o[row][col] = tower_read_q[row][col].hoe;
      assign fg_o[row][col]  = tower_read_q[row][col].fg;
    end
  end

  assign valid_o = valid_read_q;

  // ASSERTIONS
  logic [1:0][SinceBits-1:0] since_select_q;  // cycles since each buffer was selected

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_select_q <= '1;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (select_load_q && (done_buffer_q == b[0])) begin
          since_select_q[b] <= '0;
        end else if (since_select_q[b] != '1) begin
          since_select_q[b] <= since_select_q[b] + SinceBits'(1);
        end
      end
    end
  end

  // The reset only disables the checks below, it is not sampled as data.
  // verilator lint_off SYNCASYNCNET
  initial begin
    a_links_cover_grid : assert (TowersPerLink * Links == Rows * Cols);
    a_row_pairs : assert (TowersPerLink % Rows == 0 || Rows % TowersPerLink == 0);
    a_ntt_fits : assert (CoreCols * (CoreRowLast - CoreRowFirst + 1) < (1 << NttBits));
  end

  a_fill_not_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_valid_i |-> fill_q != select_q);

  a_row_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i |->
      since_select_q[fill_q] >= SinceBits'(RowHold + ((2 * word_index_i) % Rows) / 2));

  a_strobe_after_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_valid_strobe_i |-> $past(
      word_valid_i
  ) && ($past(
      word_index_i
  ) == 3'(PayloadWords - 1)));
  // verilator lint_on SYNCASYNCNET

endmodule
