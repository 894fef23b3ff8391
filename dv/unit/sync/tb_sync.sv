// ============================================================================
// tb_sync.sv : testbench for elh_sync, elh_rst_sync and elh_clk_gate
// ============================================================================

module tb_sync;

  localparam int unsigned Width = 6;
  localparam logic [Width-1:0] ResetValue = 6'h2D;
  localparam int unsigned Steps = 5000;
  localparam int unsigned WatchdogCycles = 4 * Steps;

  // --------------------------------------------------------------------------
  // Clock, reset and DUTs
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [Width-1:0] sync_d = '0;
  logic [Width-1:0] sync_q;
  logic             raw_rst_n = 1'b0;
  logic             sync_rst_n;
  logic             gate_en = 1'b0;
  logic             gate_test_en = 1'b0;
  logic             gclk;

  elh_sync #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (sync_d),
      .q_o  (sync_q)
  );

  elh_rst_sync u_rst_sync (
      .clk   (clk),
      .rst_n (raw_rst_n),
      .rst_no(sync_rst_n)
  );

  elh_clk_gate u_clk_gate (
      .clk      (clk),
      .en_i     (gate_en),
      .test_en_i(gate_test_en),
      .gclk_o   (gclk)
  );

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  int unsigned checks = 0;

  `include "dv/common/tb_verdict.svh"

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // q follows d two rising edges later, and holds ResetValue in reset
  task automatic test_sync();
    logic [Width-1:0] history[$];
    if (sync_q !== ResetValue) fail("reset value");
    @(negedge clk);
    rst_n   = 1'b1;
    history = '{ResetValue, ResetValue};
    for (int n = 0; n < Steps; n++) begin
      sync_d = Width'($urandom);
      history.push_back(sync_d);
      @(negedge clk);
      void'(history.pop_front());
      if (sync_q !== history[0])
        fail($sformatf("q=%h, expected %h at step %0d", sync_q, history[0], n));
      checks++;
    end

    // Reset in mid-run
    #2 rst_n = 1'b0;
    #1;
    if (sync_q !== ResetValue) fail("asynchronous reset");
    checks++;
  endtask

  // Assert at once, release on the second rising edge after the raw release
  task automatic test_rst_sync();
    for (int trial = 0; trial < 50; trial++) begin
      int unsigned offset = $urandom_range(1, 6);
      @(negedge clk);
      repeat (offset < 4 ? offset : offset + 2) #1;
      raw_rst_n = 1'b0;
      #1;
      if (sync_rst_n !== 1'b0) fail("assertion not asynchronous");
      repeat ($urandom_range(1, 4)) @(negedge clk);
      repeat (offset < 4 ? offset : offset + 2) #1;
      raw_rst_n = 1'b1;
      @(posedge clk);
      #1;
      if (sync_rst_n !== 1'b0) fail("released after one edge");
      @(posedge clk);
      #1;
      if (sync_rst_n !== 1'b1) fail("not released after two edges");
      checks++;
    end
  endtask

  // Rising edges of gclk, counted between checks
  int unsigned gclk_edges = 0;
  always @(posedge gclk) gclk_edges++;

  // The enable sampled while clk is low decides the next pulse. Changes
  // while clk is high must not shorten or create a pulse.
  task automatic test_clk_gate();
    for (int n = 0; n < Steps; n++) begin
      logic enable;
      int unsigned edges_before;
      @(negedge clk);
      gate_en = 1'($urandom_range(1));
      gate_test_en = $urandom_range(7) == 0;
      enable = gate_en || gate_test_en;
      edges_before = gclk_edges;
      #1;
      if (gclk !== 1'b0) fail("gclk high while clk low");
      @(posedge clk);
      #1;
      if (gclk !== enable) fail($sformatf("gclk=%0b, expected %0b at step %0d", gclk, enable, n));
      gate_en = !gate_en;
      gate_test_en = 1'b0;
      #1;
      if (gclk !== enable) fail("enable change while clk high reached gclk");
      if (gclk_edges - edges_before != 32'(enable)) fail("wrong number of gclk edges");
      checks++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    read_plusargs("sync");
    repeat (2) @(negedge clk);

    case (test_name)
      "sync":     test_sync();
      "rst_sync": test_rst_sync();
      "clk_gate": test_clk_gate();
      default:    fail("unknown test");
    endcase

    if (checks == 0) fail("nothing checked");
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
