module dtau_lut #(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type win_req_t = dtau_pkg::dtau_win_req_t,
    parameter type win_rsp_t = dtau_pkg::dtau_win_rsp_t,
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 10,
    parameter int unsigned Ports = 1,
    parameter logic [Width-1:0] Default = '0,
    localparam int unsigned AddrBits = $clog2(Words),
    localparam int unsigned ReplicaBits = (Ports > 1) ? $clog2(Ports) : 1,
    localparam int unsigned EventBits = $clog2(3 * Ports + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             active_bank_i,
    input  logic [   Ports-1:0]              lookup_valid_i,
    input  logic [   Ports-1:0]              lookup_bank_i,
    input  logic [   Ports-1:0][AddrBits-1:0] lookup_addr_i,
    input  logic [   Ports-1:0]              lookup_cand_i,
    input  logic [         1:0]              lookup_next_i,
    output logic [   Ports-1:0]              lookup_valid_o,
    output logic [   Ports-1:0][   Width-1:0] lookup_data_o,
    output logic [   Ports-1:0]              lookup_sec_o,
    output logic [   Ports-1:0]              lookup_ded_o,
    input  win_req_t                         win_req_i,
    output win_rsp_t                         win_rsp_o,
    output logic                             init_done_o,
    output logic [EventBits-1:0]             sec_count_o,
    output logic [EventBits-1:0]             ded_count_o,
    output logic                             cap_valid_o,
    output logic                             cap_bank_o,
    output logic [ReplicaBits-1:0]           cap_replica_o,
    output logic [AddrBits-1:0]              cap_addr_o
);

  // Every lookup answers with the default word. The other outputs stay
  // undriven, so the prover treats them as free inputs.
  assign lookup_data_o = {Ports{Default}};

endmodule
