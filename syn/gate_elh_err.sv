// ============================================================================
// gate_elh_err.sv : reset test of the elh_err netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_err_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned EventW = 41;
  localparam int unsigned StatusW = 78;
  localparam int unsigned RunCycles = 20;

  // Reset value of WD_CFG, as the register file drives it
  localparam logic [17:0] CfgReset = {5'd0, 8'd255, 5'd12};

  logic [Ports*EventW-1:0] events;
  logic [     StatusW-1:0] status;
  logic                    irq;

  `include "syn/gate_reset.svh"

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
      .in_scan_i  (128'd0),
      .sleep_i    (32'd0),
      .status_o   (status),
      .irq_o      (irq)
  );

  // With idle inputs no cause can be raised, so every output is a known zero
  task automatic check_outputs();
    expect_bits("status_o", status, '0, '1);
    expect_bits("irq_o", irq, '0, '1);
  endtask

endmodule
