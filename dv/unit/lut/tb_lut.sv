module tb_lut;

  import dtau_pkg::*;

  localparam dtau_cfg_t Cfg = CfgBuild;
  localparam int unsigned CalWords = 1 << cal_addr_bits(Cfg);
  localparam int unsigned IsoWords = 1 << iso_addr_bits(Cfg);
  localparam int unsigned ShapeWords = 1 << eg_shape_addr_bits(Cfg);
  localparam int unsigned HoeWords = 1 << eg_hoe_addr_bits(Cfg);

  logic clk;
  logic rst_n;
  bit cal_done;
  bit iso_done;
  bit shape_done;
  bit hoe_done;
  int cal_errors;
  int iso_errors;
  int shape_errors;
  int hoe_errors;
  bit [4:0] code_done;
  int code_errors[5];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // SECDED CODES OF THE FIVE LUT WIDTHS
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

  secded_check #(
      .Width   (EgShapeWordBits),
      .CodeBits(39)
  ) u_shape_code (
      .done_o  (code_done[3]),
      .errors_o(code_errors[3])
  );

  secded_check #(
      .Width   (EgHoeWordBits),
      .CodeBits(22)
  ) u_hoe_code (
      .done_o  (code_done[4]),
      .errors_o(code_errors[4])
  );

  // LUTS OF THE CALIBRATION, ISOLATION, SHAPE AND H/E SHAPES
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

  lut_bench #(
      .Name   ("shape"),
      .Words  (ShapeWords),
      .Width  (EgShapeWordBits),
      .Ports  (2),
      .Default('0),
      .Busy   (Cfg.NumOut / 2)
  ) u_shape (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (shape_done),
      .errors_o(shape_errors)
  );

  lut_bench #(
      .Name   ("hoe"),
      .Words  (HoeWords),
      .Width  (EgHoeWordBits),
      .Ports  (2),
      .Default('0),
      .Busy   (Cfg.NumOut / 2)
  ) u_hoe (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (hoe_done),
      .errors_o(hoe_errors)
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
      wait (cal_done && iso_done && shape_done && hoe_done && &code_done);
      begin
        repeat (400000) @(negedge clk);
        $error("MISMATCH lut: watchdog expired");
      end
    join_any
    disable fork;

    errors = cal_errors + iso_errors + shape_errors + hoe_errors;
    foreach (code_errors[index]) errors += code_errors[index];
    if (errors == 0 && cal_done && iso_done && shape_done && hoe_done && &code_done) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "lut: %0d errors", errors);
    end
    $finish;
  end

endmodule
