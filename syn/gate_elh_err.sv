// ============================================================================
// gate_elh_err.sv : reset test of the elh_err netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_err_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned EventW = 41;
  localparam int unsigned StatusW = 74;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 20;

  // Reset value of WD_CFG, as the register file drives it
  localparam logic [17:0] CfgReset = {5'd0, 8'd255, 5'd12};

  logic                      clk;
  logic                      rst_n;
  logic [Ports*EventW-1:0]   events;
  logic [       StatusW-1:0] status;
  logic                      irq;
  int                        errors;
  logic [       StatusW:0]   outputs;

  // Idle inputs
  assign events = '0;

  elh_err u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_i      (CfgReset),
      .clear_i    (5'd0),
      .event_i    (events),
      .vc_queued_i(128'd0),
      .vc_moved_i (128'd0),
      .sleep_i    (32'd0),
      .status_o   (status),
      .irq_o      (irq)
  );

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Every flop starts at X. With idle inputs no cause can be raised, so every
  // output must be a known zero once reset is released.
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;

    repeat (RunCycles) begin
      @(negedge clk);
      outputs = {status, irq};
      if (outputs !== '0) begin
        errors++;
        $display("cycle %0t: outputs %h, expected zero", $time, outputs);
      end
    end

    if (errors == 0) begin
      $display("PASS gate_reset");
    end else begin
      $display("FAIL gate_reset: %0d cycles with an unknown or nonzero output", errors);
    end
    $finish;
  end

endmodule
