// Test results, clock and watchdog of a unit bench that counts errors per test

// The including module declares clk and Watchdog
int unsigned     passed = 0;
int unsigned     failed = 0;
int unsigned     errors = 0;
longint unsigned cycle = 0;

always #1 clk = ~clk;

always @(posedge clk) begin
  cycle++;
  if (cycle > Watchdog) begin
    $display("FAIL: watchdog expired at cycle %0d", cycle);
    failed++;
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1, "watchdog");
  end
end

function automatic void fail(string msg);
  errors++;
  if (errors < 40) $display("[%0t] ERROR: %s", $time, msg);
endfunction

// A test passes when it found no error
task automatic count_test(string name, int unsigned found);
  if (found == 0) begin
    passed++;
    $display("PASS: %s", name);
  end else begin
    failed++;
    $display("FAIL: %s (%0d errors)", name, found);
  end
endtask

task automatic end_bench(string unit);
  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "%s bench failed", unit);
  $finish;
endtask
