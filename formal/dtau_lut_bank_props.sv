module dtau_lut_bank_props #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 10,
    parameter int unsigned Ports = 1,
    parameter logic [Width-1:0] Default = '0,
    localparam int unsigned AddrBits = $clog2(Words),
    localparam int unsigned CheckBits = $clog2(Width + $clog2(Width + 1) + 1),
    localparam int unsigned CodeBits = Width + CheckBits + 1
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic                                            init_done_q,
    input logic [   Ports-1:0]                             lookup_valid_i,
    input logic [   Ports-1:0]                             lookup_bank_i,
    input logic [   Ports-1:0][AddrBits-1:0]               lookup_addr_i,
    input logic [   Ports-1:0]                             lookup_valid_o,
    input logic [   Ports-1:0][   Width-1:0]               lookup_data_o,
    input logic [   Ports-1:0]                             lookup_ded_o,
    input logic                                            win_issue,
    input logic                                            win_bank,
    input logic                                            win_write,
    input logic [AddrBits-1:0]                             win_addr,
    input logic [CodeBits-1:0]                             win_code,
    input logic [         1:0][   Ports-1:0]               ram_req,
    input logic [         1:0][   Ports-1:0]               ram_we,
    input logic [         1:0][   Ports-1:0][AddrBits-1:0] ram_addr,
    input logic [         1:0][   Ports-1:0][CodeBits-1:0] ram_wdata,
    input logic [         1:0][   Ports-1:0][CodeBits-1:0] fixed_code,
    input logic [         1:0][   Ports-1:0][   Width-1:0] fixed_data,
    input logic [         1:0][   Ports-1:0]               word_sec,
    input logic [         1:0][   Ports-1:0]               word_ded
);

  // LAST CYCLE OF EACH PORT AND LOOKUP
  logic [      1:0][Ports-1:0]               read_q;
  logic [      1:0][Ports-1:0][AddrBits-1:0] addr_q;
  logic [Ports-1:0]                          look_q;
  logic [Ports-1:0]                          look_bank_q;
  logic [Ports-1:0]                          result_q;
  logic [Ports-1:0][Width-1:0]               result_data_q;
  logic [Ports-1:0]                          result_ded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= '0;
      look_q   <= '0;
      result_q <= '0;
    end else begin
      read_q   <= ram_req & ~ram_we;
      look_q   <= lookup_valid_i & {Ports{init_done_q}};
      result_q <= look_q;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_q      <= ram_addr;
    look_bank_q <= lookup_bank_i;
    for (int unsigned port = 0; port < Ports; port++) begin
      result_ded_q[port] <= word_ded[look_bank_q[port]][port];
      result_data_q[port] <= word_ded[look_bank_q[port]][port] ? Default :
          fixed_data[look_bank_q[port]][port];
    end
  end

  // PROPERTIES
  for (genvar b = 0; b < 2; b++) begin : g_bank_props
    for (genvar r = 0; r < Ports; r++) begin : g_replica_props
      logic window_write;
      logic scrub_rewrite;

      assign window_write = win_issue && win_write && win_bank == 1'(b)
          && ram_addr[b][r] == win_addr && ram_wdata[b][r] == win_code;
      assign scrub_rewrite = read_q[b][r] && addr_q[b][r] == ram_addr[b][r]
          && ram_wdata[b][r] == fixed_code[b][r] && word_sec[b][r] && !word_ded[b][r];

      always_comb begin
        if (rst_ni && init_done_q) begin
          if (lookup_valid_i[r] && lookup_bank_i[r] == 1'(b)) begin
            lookup_reads_its_bank :
            assert (ram_req[b][r] && !ram_we[b][r] && ram_addr[b][r] == lookup_addr_i[r]);
          end
          if (ram_req[b][r] && ram_we[b][r]) begin
            write_is_window_or_scrub : assert (window_write || scrub_rewrite);
          end
        end
      end
    end
  end

  for (genvar r = 0; r < Ports; r++) begin : g_result_props
    always_comb begin
      if (rst_ni && result_q[r]) begin
        result_from_lookup_bank :
        assert (lookup_valid_o[r]
                                          && lookup_data_o[r] == result_data_q[r]
                                          && lookup_ded_o[r] == result_ded_q[r]);
      end
    end
  end

endmodule
