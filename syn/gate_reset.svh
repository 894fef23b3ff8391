// ============================================================================
// gate_reset.svh : clock, reset and checks of the netlist reset tests
// ============================================================================

// Included in the body of each unit's test module, which declares RunCycles
// and the task check_outputs. check_outputs runs at every falling edge from
// the second cycle of reset on, and can tell the two phases apart by phase.

localparam int unsigned ResetCycles = 4;
localparam int unsigned CheckW = 512;

// Cycles allowed for a test's own checks after the idle cycles. The APB reads
// of the elh_csr test need fewer than 1,000.
localparam int unsigned HoldLimit = 2000;
localparam int unsigned TimeoutCycles = 2 + ResetCycles + RunCycles + HoldLimit;

logic        clk;
logic        rst_n;
int          errors;
int          cycle;
string       phase;

// A test with checks of its own after the idle cycles raises verdict_holds
// at time zero and lowers it when they are done. It has no initializer, so
// nothing can overwrite the raise.
int unsigned verdict_holds;

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// Fields qualified by a valid bit are outside care, as they are not reset
// and mean nothing while it is low. A bit inside care that is X fails.
task automatic expect_bits(string name, logic [CheckW-1:0] actual, logic [CheckW-1:0] expected,
                           logic [CheckW-1:0] care);
  if ((actual & care) !== (expected & care) || (^(actual & care)) === 1'bx) begin
    errors++;
    if (errors <= 10) begin
      $display("%s cycle %0d: %s is %0h, expected %0h", phase, cycle, name, actual & care,
               expected & care);
    end
  end
endtask

always @(negedge clk) begin
  if (phase != "") begin
    check_outputs();
    cycle++;
  end
end

task automatic wait_run();
  wait (phase == "run" && cycle == RunCycles);
endtask

// ----------------------------------------------------------------------------
// Clock, reset and verdict
// ----------------------------------------------------------------------------
initial begin
  clk = 1'b0;
  forever #1.5 clk = !clk;
end

// Every flop starts at X
initial begin
  rst_n = 1'b0;
  repeat (2) @(posedge clk);
  phase = "reset";
  cycle = 1;
  repeat (ResetCycles - 1) @(posedge clk);
  #0.5 rst_n = 1'b1;
  phase = "run";
  cycle = 0;

  wait_run();
  wait (verdict_holds == 0);
  if (errors == 0) begin
    $display("PASS gate_reset");
  end else begin
    $display("FAIL gate_reset: %0d wrong or unknown outputs", errors);
  end
  $finish;
end

// A run that never reaches its verdict fails. A loop in the netlist that
// stops simulated time is not caught here, only by a limit on the run.
initial begin
  repeat (TimeoutCycles) @(posedge clk);
  $display("FAIL gate_reset: no verdict within %0d cycles", TimeoutCycles);
  $finish;
end
