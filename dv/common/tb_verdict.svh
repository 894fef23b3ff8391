// ============================================================================
// tb_verdict.svh : test selection, watchdog and failure of a unit testbench
// ============================================================================

// The including bench declares clk and WatchdogCycles.

string       test_name;
int unsigned seed;
int unsigned cycle = 0;

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WatchdogCycles) begin
    $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
    $fatal(1);
  end
end

task automatic fail(string reason);
  $display("FAIL %s: %s", test_name, reason);
  $fatal(1);
endtask

// Test name and seed from the plusargs
task automatic read_plusargs(string default_test);
  if (!$value$plusargs("test=%s", test_name)) test_name = default_test;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  void'($urandom(seed));
endtask
