module dtau_readout_hold_env
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               queue_i,
    input logic               data_i,
    input logic               row_valid_i,
    input logic [        2:0] row_index_i,
    input logic [OccBits-1:0] payload_occ_o,
    input logic [OccBits-1:0] desc_occ_o
);

  localparam int unsigned RowDeadline = 19;  // cycles from the request to the last row

  // REQUESTS AND ROWS
  // At most two requests wait for rows, because they are a crossing apart
  // and every group ends within 19 cycles.
  logic       request;
  logic [3:0] since_request_q;  // cycles since the last data request, up to 15
  logic [1:0] row_valid_q;  // bit i: a row i + 1 cycles ago
  logic [2:0] next_row_q;
  logic [1:0] owed_q;  // requests whose last row has not come
  logic [4:0] oldest_age_q;  // cycles since the oldest request that is owed rows
  logic [4:0] newest_age_q;
  logic       group_end;

  assign request   = queue_i && data_i;
  assign group_end = row_valid_i && row_index_i == 3'(ReadoutRows - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_request_q <= '1;
      row_valid_q <= '0;
      next_row_q <= '0;
      owed_q <= '0;
      oldest_age_q <= '0;
      newest_age_q <= '0;
    end else begin
      since_request_q <= request ? '0 : since_request_q + 4'(since_request_q != '1);
      row_valid_q <= {row_valid_q[0], row_valid_i};
      if (row_valid_i) next_row_q <= group_end ? '0 : next_row_q + 1'b1;
      owed_q <= owed_q + 2'(request) - 2'(group_end);
      newest_age_q <= request ? 5'd1 : newest_age_q + 5'(newest_age_q != '1);
      if (group_end) begin
        oldest_age_q <= newest_age_q + 5'(newest_age_q != '1);
      end else if (owed_q == '0 && request) begin
        oldest_age_q <= 5'd1;
      end else if (oldest_age_q != '1) begin
        oldest_age_q <= oldest_age_q + 1'b1;
      end
    end
  end

  // CONTRACT OF THE L1A UNIT AND THE LATENCY BUFFER
  always_comb begin
    if (rst_ni) begin
      queue_with_room : assume (!queue_i || 32'(desc_occ_o) < Cfg.DerandDescs);
      data_with_room : assume (!request || 32'(payload_occ_o) < Cfg.DerandFragments);
      requests_apart : assume (!request || 32'(since_request_q) >= CyclesPerBx - 1);
      rows_asked : assume (!row_valid_i || owed_q != '0);
      rows_in_order : assume (!row_valid_i || row_index_i == next_row_q);
      rows_two_in_a_row : assume (!(row_valid_i && &row_valid_q));
      rows_in_time : assume (owed_q == '0 || 32'(oldest_age_q) <= RowDeadline);
    end
  end

endmodule
