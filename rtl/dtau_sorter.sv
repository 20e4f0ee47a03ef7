// Top NumOut of a crossing's candidates by rank counting, one row per cycle.
module dtau_sorter #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type cand_t = dtau_cand_pkg::dtau_cand_t,  // needs valid, et, phi and eta
    parameter type side_t = logic [1:0],  // crossing flags that travel with the list
    parameter int unsigned RowSlots = Cfg.RowKeep,  // candidates per row
    localparam int unsigned NumOut = Cfg.NumOut
) (
    input logic clk_i,
    input logic rst_ni,
    input logic row_valid_i,
    input logic [2:0] row_index_i,
    input cand_t [RowSlots-1:0] cand_i,
    input dtau_pkg::dtau_xing_t xing_i,
    input side_t side_i,  // sampled with the last row
    output logic sorted_valid_o,  // outputs then hold for one crossing
    output cand_t [NumOut-1:0] sorted_o,
    output logic [4:0] sort_overflow_o,
    output dtau_pkg::dtau_xing_t xing_o,
    output side_t side_o
);

  import dtau_pkg::*;

  localparam int unsigned CoreRows = core_rows(Cfg);
  localparam int unsigned NumCand = CoreRows * RowSlots;
  localparam int unsigned EarlyCand = NumCand - RowSlots;  // slots that can precede a row
  localparam int unsigned RankBits = $clog2(NumCand);
  localparam int unsigned KeptBits = $clog2(NumCand + 1);

  // SORT KEY
  // The et field ranks first, greater ahead, then lower phi and lower eta.
  // An empty slot has key 0 and never outranks a valid one.
  localparam int unsigned KeyBits = 1 + $bits(cand_i[0].et) + PhiIdxBits + EtaIdxBits;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [KeyBits-1:0] sort_key(cand_t cand);
    /* verilator lint_on UNUSEDSIGNAL */
    return cand.valid ? {1'b1, cand.et, ~cand.phi, ~cand.eta} : '0;
  endfunction

  // Row 0 to the select cycle. The schedule is sized for eight core rows, so
  // every build has the same latency.
  localparam int unsigned SelectDelay = 9;

  // ROW 0 TIMING
  logic [SelectDelay-1:0] row0_pipe_q;
  logic                   select;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row0_pipe_q <= '0;
    end else begin
      row0_pipe_q <= {row0_pipe_q[SelectDelay-2:0], row_valid_i && (row_index_i == '0)};
    end
  end

  assign select = row0_pipe_q[SelectDelay-1];

  // COMPARE NEW ROW WITH STORED SLOTS
  cand_t [ NumCand-1:0]                slot_q;
  logic  [RowSlots-1:0][EarlyCand-1:0] older_gt_q;  // stored slot outranks new candidate
  logic  [RowSlots-1:0][ RowSlots-1:0] row_gt_q;  // row neighbour outranks new candidate
  logic                                compared_q;
  logic  [         2:0]                compared_row_q;
  logic  [RowSlots-1:0]                compared_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compared_q <= 1'b0;
    end else begin
      compared_q <= row_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    compared_row_q <= row_index_i;
    for (int fresh = 0; fresh < RowSlots; fresh++) begin
      compared_valid_q[fresh] <= cand_i[fresh].valid;
      for (int slot = 0; slot < EarlyCand; slot++) begin
        older_gt_q[fresh][slot] <= sort_key(slot_q[slot]) > sort_key(cand_i[fresh]);
      end
      for (int other = 0; other < RowSlots; other++) begin
        row_gt_q[fresh][other] <= sort_key(cand_i[other]) > sort_key(cand_i[fresh]);
      end
    end
  end

  // SLOT STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else if (row_valid_i) begin
      for (int fresh = 0; fresh < RowSlots; fresh++) begin
        slot_q[32'(row_index_i)*RowSlots+fresh] <= cand_i[fresh];
      end
    end
  end

  // RANK UPDATE
  // A slot's rank counts the candidates of its crossing that outrank it.
  // Stored slots gain the new candidates that beat them, and a new slot
  // starts from the stored slots and neighbours that beat it.
  logic [ NumCand-1:0][RankBits-1:0] rank_q;
  logic [KeptBits-1:0]               kept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
      kept_q <= '0;
    end else if (compared_q) begin
      for (int slot = 0; slot < EarlyCand; slot++) begin
        if (32'(slot / RowSlots) < 32'(compared_row_q)) begin
          logic [RankBits-1:0] beaten;
          beaten = '0;
          for (int fresh = 0; fresh < RowSlots; fresh++) begin
            beaten = beaten + RankBits'(!older_gt_q[fresh][slot]);
          end
          rank_q[slot] <= rank_q[slot] + beaten;
        end
      end

      for (int fresh = 0; fresh < RowSlots; fresh++) begin
        logic [RankBits-1:0] above;
        above = '0;
        for (int slot = 0; slot < EarlyCand; slot++) begin
          if (32'(slot / RowSlots) < 32'(compared_row_q)) begin
            above = above + RankBits'(older_gt_q[fresh][slot]);
          end
        end
        for (int other = 0; other < RowSlots; other++) begin
          if (other != fresh) above = above + RankBits'(row_gt_q[fresh][other]);
        end
        rank_q[32'(compared_row_q)*RowSlots+fresh] <= above;
      end

      begin
        logic [KeptBits-1:0] row_kept;
        row_kept = '0;
        for (int fresh = 0; fresh < RowSlots; fresh++) begin
          row_kept = row_kept + KeptBits'(compared_valid_q[fresh]);
        end
        kept_q <= ((compared_row_q == '0) ? '0 : kept_q) + row_kept;
      end
    end
  end

  // CROSSING SUMMARY
  dtau_xing_t last_xing_q;
  side_t      last_side_q;

  always_ff @(posedge clk_i) begin
    if (row_valid_i && 32'(row_index_i) == CoreRows - 1) begin
      last_xing_q <= xing_i;
      last_side_q <= side_i;
    end
  end

  // SELECT BY RANK
  cand_t [NumOut-1:0] pick;
  logic  [       4:0] overflow;

  always_comb begin
    pick = '0;
    for (int rank = 0; rank < NumOut; rank++) begin
      for (int slot = 0; slot < NumCand; slot++) begin
        if (slot_q[slot].valid && 32'(rank_q[slot]) == rank) begin
          pick[rank] = pick[rank] | slot_q[slot];
        end
      end
    end
    overflow = (32'(kept_q) > NumOut) ? 5'(32'(kept_q) - NumOut) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sorted_valid_o  <= 1'b0;
      sorted_o        <= '0;
      sort_overflow_o <= '0;
      xing_o          <= '0;
      side_o          <= '0;
    end else begin
      sorted_valid_o <= select;
      if (select) begin
        sorted_o        <= pick;
        sort_overflow_o <= overflow;
        xing_o          <= last_xing_q;
        side_o          <= last_side_q;
      end
    end
  end

  // ASSERTIONS
  logic [NumOut-1:0] sent;

  always_comb begin
    for (int rank = 0; rank < NumOut; rank++) begin
      sent[rank] = sorted_o[rank].valid;
    end
  end

  if (CoreRows + 1 > SelectDelay) begin : gen_schedule_check
    $error("dtau_sorter: too many core rows for the schedule");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_valid_i && 32'(row_index_i) < CoreRows - 1 |=>
                   row_valid_i && row_index_i == $past(
      row_index_i
  ) + 3'd1)
  else $error("dtau_sorter: rows out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_valid_i |-> 32'(row_index_i) < CoreRows)
  else $error("dtau_sorter: row index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_valid_i && row_index_i == '0 |-> !(|row0_pipe_q[SelectDelay-2:0]))
  else $error("dtau_sorter: crossings closer than the select delay");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sorted_valid_o |-> 32'(xing_o.seeds) ==
                   32'($countones(
      sent
  )) + 32'(xing_o.presort_overflow) + 32'(sort_overflow_o))
  else $error("dtau_sorter: seed conservation");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !select |=> $stable(sorted_o))
  else $error("dtau_sorter: output changed between crossings");

endmodule
