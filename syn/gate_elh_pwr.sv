// ============================================================================
// gate_elh_pwr.sv : reset test of the elh_pwr netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_pwr_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned PwrCfgW = 78;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned SelW = 7;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 20;

  // Sleep state of a port that has requested sleep and has no acknowledge
  localparam logic [1:0] SleepEntering = 2'd1;

  logic               clk;
  logic               rst_n;
  logic [  Ports-1:0] sleep_req;
  logic [  Ports-1:0] block;
  logic [2*Ports-1:0] sleep;
  logic [  Ports-1:0] shed;
  logic [  Ports-1:0] class_awake;
  int                 errors;

  // Every port drained and idle. A zero configuration has no idle wait and
  // never sheds, so each port requests sleep and stays in it.
  elh_pwr u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pwr_cfg_i      ({PwrCfgW{1'b0}}),
      .own_i          (15'd0),
      .port_cfg_i     ({(Ports * PortCfgW) {1'b0}}),
      .sweep_busy_i   (1'b0),
      .sel_i          ({(Ports * SelW) {1'b0}}),
      .restore_i      (16'd0),
      .sent_i         (16'd0),
      .sent_tail_i    (16'd0),
      .drained_i      (16'hffff),
      .col_busy_i     (16'd0),
      .out_sleep_ack_i(16'd0),
      .out_sleep_req_o(sleep_req),
      .block_o        (block),
      .sleep_o        (sleep),
      .shed_o         (shed),
      .class_awake_o  (class_awake)
  );

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Every flop starts at X
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;

    repeat (RunCycles) begin
      @(negedge clk);
      if ((^{sleep_req, block, sleep, shed, class_awake}) === 1'bx) begin
        errors++;
        $display("cycle %0t: unknown output", $time);
      end
    end

    // Settled state
    if (sleep_req !== '1 || block !== '1 || sleep !== {Ports{SleepEntering}} ||
        shed !== '0 || class_awake !== '1) begin
      errors++;
      $display("request %h block %h sleep %h shed %h awake %h, expected every port entering sleep",
               sleep_req, block, sleep, shed, class_awake);
    end

    if (errors == 0) begin
      $display("PASS gate_reset");
    end else begin
      $display("FAIL gate_reset: %0d unknown or wrong outputs", errors);
    end
    $finish;
  end

endmodule
