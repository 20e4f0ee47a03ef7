// Row stream checks of a unit that gives one core row per cycle.
module dtau_row_stream_sva #(
    parameter int unsigned CoreRows = 8,
    parameter int unsigned RowDelay = 12,  // crossing strobe to core row 0
    parameter int unsigned Slots = 1,
    parameter type slot_t = dtau_pkg::dtau_cluster_t  // has a valid field
) (
    input logic clk_i,
    input logic rst_ni,
    input logic xing_valid_i,
    input logic load_i,
    input logic stream_i,
    input logic row_valid_i,
    input logic [2:0] row_index_i,
    input slot_t [Slots-1:0] slots_i
);

  localparam int unsigned RowIdxBits = 3;

  // ROW SCHEDULE
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xing_valid_i |-> ##RowDelay row_valid_i && row_index_i == '0)
  else $error("core row 0 not %0d cycles after the crossing strobe", RowDelay);

  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !stream_i)
  else $error("grid loaded while the previous crossing is still streaming");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && row_index_i != RowIdxBits'(CoreRows - 1)
      |=> row_valid_i && row_index_i == $past(
      row_index_i
  ) + 1'b1)
  else $error("core rows not consecutive");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && row_index_i == RowIdxBits'(CoreRows - 1) |=> !row_valid_i)
  else $error("row stream longer than the core");

  // SLOTS
  for (genvar k = 0; k < Slots; k++) begin : g_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) !slots_i[k].valid |-> slots_i[k] == '0)
    else $error("empty slot %0d not cleared", k);
    assert property (@(posedge clk_i) disable iff (!rst_ni) slots_i[k].valid |-> row_valid_i)
    else $error("slot %0d valid outside a row", k);
  end

endmodule
