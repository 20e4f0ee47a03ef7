// DUMP AND VERDICT
// Included in the body of a bench that declares Cfg and its cycle count.
localparam int MaxReported = 20;

int errors = 0;
int dump;

function automatic void fail(string text);
  errors++;
  if (errors <= MaxReported) $display("MISMATCH cycle %0d: %s", cycle, text);
endfunction

// Seeds the bench and opens its dump, whose first line names the build
function automatic void open_dump(string name);
  int seed;
  if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
  dump = $fopen(name, "w");
  if (dump == 0) $fatal(1, "cannot open %s", name);
  $fdisplay(dump, "CFG %s", (Cfg.NumLinks == 4) ? "reduced" : (Cfg.HasPileup ? "full" : "min"));
endfunction

// One grid row as a tag, the row and a value per column
function automatic void dump_row(string tag, int row, int values[Cfg.GridCols]);
  string line;
  line = $sformatf("%s %0d", tag, row);
  foreach (values[col]) line = {line, $sformatf(" %0d", values[col])};
  $fdisplay(dump, "%s", line);
endfunction

task automatic end_test(string unit);
  $fdisplay(dump, "END");
  $fclose(dump);
  if (errors == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $display("TEST FAILED");
    $fatal(1, "%s: %0d errors", unit, errors);
  end
endtask
