// WATCHDOG
// The including testbench declares clk, WatchdogCycles and MaxReports. Each process takes its
// random seed in declaration order, so the include stays where the watchdog stood.
int cycle = 0;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WatchdogCycles) begin
    $fatal(1, "watchdog expired after %0d cycles", cycle);
  end
end

// RESULTS
int passed = 0;
int failed = 0;

function automatic void check(bit ok, string what);
  if (ok) begin
    passed++;
  end else begin
    failed++;
    if (failed <= MaxReports) begin
      $error("cycle %0d: %s", cycle, what);
    end
  end
endfunction
