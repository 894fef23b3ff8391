// ============================================================================
// tb_vc_buf.sv : testbench for elh_vc_buf and elh_credit_mirror
// ============================================================================

module tb_vc_buf;

  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Benches
  // --------------------------------------------------------------------------
  // A row buffer of the full preset, a column buffer and the row buffer of
  // the formal preset
  string       test_name;
  int unsigned seed;
  logic        row_done;
  logic        col_done;
  logic        formal_done;
  int unsigned cycle = 0;

  vc_buf_bench #(
      .Depth     (16),
      .ListsPerVc(8)
  ) u_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_name(test_name),
      .seed     (seed),
      .done_o   (row_done)
  );

  vc_buf_bench #(
      .Depth     (16),
      .ListsPerVc(1)
  ) u_col (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_name(test_name),
      .seed     (seed + 2000),
      .done_o   (col_done)
  );

  vc_buf_bench #(
      .Depth     (10),
      .ListsPerVc(2)
  ) u_formal (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_name(test_name),
      .seed     (seed + 1000),
      .done_o   (formal_done)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1);
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (row_done && col_done && formal_done);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
