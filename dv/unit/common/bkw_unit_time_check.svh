// CLOCK
// The including testbench declares clk and MaxReports, and keeps its own watchdog after its
// main initial block. Each process takes its random seed in declaration order, so a process
// moved ahead of the main block changes the stimulus.
initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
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
      $display("FAIL at %0t: %s", $time, what);
    end
  end
endfunction
