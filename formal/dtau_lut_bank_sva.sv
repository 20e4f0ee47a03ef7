module dtau_lut_bank_sva #(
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
    input logic [         1:0][   Ports-1:0][CodeBits-1:0] fixed_code,
    input logic [         1:0][   Ports-1:0][   Width-1:0] fixed_data,
    input logic [         1:0][   Ports-1:0]               word_sec,
    input logic [         1:0][   Ports-1:0]               word_ded
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar r = 0; r < Ports; r++) begin : g_replica
      // Port of this replica, reached by name in the bound LUT
      logic                ram_req;
      logic                ram_we;
      logic [AddrBits-1:0] ram_addr;
      logic [CodeBits-1:0] ram_wdata;
      logic                read_q;
      logic [AddrBits-1:0] addr_q;
      logic                window_write;
      logic                scrub_rewrite;

      assign ram_req = gen_bank[b].gen_replica[r].ram_req;
      assign ram_we = gen_bank[b].gen_replica[r].ram_we;
      assign ram_addr = gen_bank[b].gen_replica[r].ram_addr;
      assign ram_wdata = gen_bank[b].gen_replica[r].ram_wdata;

      always_ff @(posedge clk_i) begin
        read_q <= ram_req && !ram_we;
        addr_q <= ram_addr;
      end

      assign window_write = win_issue && win_write && win_bank == 1'(b)
          && ram_addr == win_addr && ram_wdata == win_code;
      assign scrub_rewrite = read_q && addr_q == ram_addr
          && ram_wdata == fixed_code[b][r] && word_sec[b][r] && !word_ded[b][r];

      lookup_reads_its_bank :
      assert property (init_done_q && lookup_valid_i[r] && lookup_bank_i[r] == 1'(b)
                       |-> ram_req && !ram_we && ram_addr == lookup_addr_i[r]);

      write_is_window_or_scrub :
      assert property (init_done_q && ram_req && ram_we |-> window_write || scrub_rewrite);
    end
  end

  property result_of_bank(int unsigned port);
    logic b
    ;
    logic ded
    ;
    logic [Width-1:0] data;
    (init_done_q && lookup_valid_i[port],
    b = lookup_bank_i[port]
    ) ##1 (1,
    ded = word_ded[b][port]
    ,
    data = fixed_data[b][port]
    ) |=> lookup_valid_o[port] && lookup_ded_o[port] == ded &&
        lookup_data_o[port] == (ded ? Default : data);
  endproperty

  for (genvar r = 0; r < Ports; r++) begin : g_result
    result_from_lookup_bank :
    assert property (result_of_bank(r));
  end

endmodule
