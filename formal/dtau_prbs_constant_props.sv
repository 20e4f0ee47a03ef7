module dtau_prbs_constant_props (
    input logic                        clk_i,
    input logic                        rst_ni,
    input dtau_pkg::dtau_prbs_status_t status_i
);

  import dtau_pkg::*;

  always_comb begin
    if (rst_ni) begin
      never_locked : assert (status_i.state != PrbsLocked);
      nothing_counted : assert (status_i.errors == '0 && status_i.words == '0);
    end
  end

endmodule
