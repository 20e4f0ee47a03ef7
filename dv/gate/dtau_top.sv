// Gate-level stand-in for the top that maps its ports onto the synthesized netlist.
module dtau_top
  import dtau_pkg::*;
#(
    parameter dtau_pkg::dtau_cfg_t Cfg = dtau_pkg::CfgBuild,
    parameter type axil_req_t = dtau_pkg::dtau_axil_req_t,
    parameter type axil_rsp_t = dtau_pkg::dtau_axil_rsp_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       bc0_i,
    input  dtau_link_t link_rx_i [Cfg.NumLinks],
    input  dtau_link_t exch_rx_i [NumExchLanes],
    output dtau_link_t link_tx_o [  NumTxLinks],
    input  axil_req_t  axil_req_i,
    output axil_rsp_t  axil_rsp_o,
    output logic       irq_o,
    input  logic       l1a_i,
    input  logic       ecr_i,
    output dtau_daq_t  daq_tx_o,
    input  logic       daq_ready_i,
    output logic       busy_o
);

  localparam int unsigned NumLinks = Cfg.NumLinks;
  localparam int unsigned LinkBits = $bits(dtau_link_t);
  localparam int unsigned OutLinks = NumTxLinks;

  // PORT MAPPING
  // Synthesis flattens an unpacked array port with element 0 in the top bits.
  logic [NumLinks*LinkBits-1:0] link_rx;
  logic [NumExchLanes*LinkBits-1:0] exch_rx;
  logic [OutLinks*LinkBits-1:0] link_tx;
  logic [$bits(axil_rsp_t)-1:0] axil_rsp;

  for (genvar link = 0; link < NumLinks; link++) begin : gen_rx
    assign link_rx[(NumLinks-1-link)*LinkBits+:LinkBits] = link_rx_i[link];
  end

  for (genvar lane = 0; lane < NumExchLanes; lane++) begin : gen_exch_rx
    assign exch_rx[(NumExchLanes-1-lane)*LinkBits+:LinkBits] = exch_rx_i[lane];
  end

  for (genvar link = 0; link < OutLinks; link++) begin : gen_tx
    assign link_tx_o[link] = link_tx[(OutLinks-1-link)*LinkBits+:LinkBits];
  end

  assign axil_rsp_o = axil_rsp_t'(axil_rsp);

  // NETLIST
  dtau_top_netlist u_netlist (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .bc0_i      (bc0_i),
      .link_rx_i  (link_rx),
      .exch_rx_i  (exch_rx),
      .link_tx_o  (link_tx),
      .axil_req_i (axil_req_i),
      .axil_rsp_o (axil_rsp),
      .irq_o      (irq_o),
      .l1a_i      (l1a_i),
      .ecr_i      (ecr_i),
      .daq_tx_o   (daq_tx_o),
      .daq_ready_i(daq_ready_i),
      .busy_o     (busy_o)
  );

endmodule
