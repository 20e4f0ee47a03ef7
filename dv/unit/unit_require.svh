// COVERAGE GOALS
// Included in the body of a bench that declares its checks and errors counts.
task automatic require(input int count, input string what);
  checks++;
  if (count == 0) begin
    errors++;
    $display("COVERAGE %s never reached", what);
  end
endtask
