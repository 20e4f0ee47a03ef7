module tb_lut;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned CalWords = 1 << cal_addr_bits(Cfg);
  localparam int unsigned IsoWords = 1 << iso_addr_bits(Cfg);

  logic clk;
  logic rst_n;
  bit cal_done;
  bit iso_done;
  int cal_errors;
  int iso_errors;
  bit [2:0] code_done;
  int code_errors[3];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SECDED CODES OF THE THREE LUT WIDTHS
  secded_check #(
      .Width   (CalFactorBits),
      .CodeBits(15)
  ) u_cal_code (
      .done_o  (code_done[0]),
      .errors_o(code_errors[0])
  );

  secded_check #(
      .Width   (2 * IsoThrBits),
      .CodeBits(24)
  ) u_iso_code (
      .done_o  (code_done[1]),
      .errors_o(code_errors[1])
  );

  secded_check #(
      .Width   (PileupBits),
      .CodeBits(13)
  ) u_pileup_code (
      .done_o  (code_done[2]),
      .errors_o(code_errors[2])
  );

  // LUTS OF THE CALIBRATION AND ISOLATION SHAPES
  lut_bench #(
      .Name   ("cal"),
      .Words  (CalWords),
      .Width  (CalFactorBits),
      .Ports  (Cfg.RowKeep),
      .Default(CalFactorBits'(CalDefault)),
      .Busy   (core_rows(Cfg))
  ) u_cal (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (cal_done),
      .errors_o(cal_errors)
  );

  lut_bench #(
      .Name   ("iso"),
      .Words  (IsoWords),
      .Width  (2 * IsoThrBits),
      .Ports  (2),
      .Default('0),
      .Busy   (Cfg.NumOut / 2)
  ) u_iso (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (iso_done),
      .errors_o(iso_errors)
  );

  // SEQUENCE
  initial begin
    int seed;
    int errors;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;

    fork
      wait (cal_done && iso_done && &code_done);
      begin
        repeat (400000) @(negedge clk);
        $error("MISMATCH lut: watchdog expired");
      end
    join_any
    disable fork;

    errors = cal_errors + iso_errors + code_errors[0] + code_errors[1] + code_errors[2];
    if (errors == 0 && cal_done && iso_done && &code_done) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "lut: %0d errors", errors);
    end
    $finish;
  end

endmodule
