// ============================================================================
// gate_elh_status.sv : reset test of the elh_status netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_status_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned StatusW = 10;
  localparam int unsigned SelW = 7;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 20;

  logic                      clk;
  logic                      rst_n;
  logic [Ports*StatusW-1:0]  status;
  logic [              2:0]  global_hint;
  logic [      Ports*8-1:0]  col_flits;
  logic [      Ports*8-1:0]  queue_flits;
  int                        errors;

  // Idle inputs, with a distinct column count on every port
  for (genvar port = 0; port < Ports; port++) begin : g_col_flits
    assign col_flits[port*8+:8] = 8'(3 + 7 * port);
  end

  elh_status u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_cfg_i    ({(Ports * PortCfgW) {1'b0}}),
      .status_i      ({(Ports * StatusW) {1'b0}}),
      .sel_i         ({(Ports * SelW) {1'b0}}),
      .head_granted_i(16'd0),
      .col_flits_i   (col_flits),
      .status_o      (status),
      .global_hint_o (global_hint),
      .queue_flits_o (queue_flits)
  );

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Every flop starts at X. No packet is routed, so the status and the hint
  // stay zero and each queue count equals its column count, which also needs
  // the routed counts to leave reset as known zeros.
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;

    repeat (RunCycles) begin
      @(negedge clk);
      if ({status, global_hint} !== '0) begin
        errors++;
        $display("cycle %0t: status %h hint %b, expected zero", $time, status, global_hint);
      end
      if (queue_flits !== col_flits) begin
        errors++;
        $display("cycle %0t: queue counts %h, expected %h", $time, queue_flits, col_flits);
      end
    end

    if (errors == 0) begin
      $display("PASS gate_reset");
    end else begin
      $display("FAIL gate_reset: %0d unknown or wrong outputs", errors);
    end
    $finish;
  end

endmodule
