// ============================================================================
// gate_elh_status.sv : reset test of the elh_status netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_status_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned StatusW = 10;
  localparam int unsigned SelW = 7;
  localparam int unsigned RunCycles = 20;

  logic [Ports*StatusW-1:0] status;
  logic [              2:0] global_hint;
  logic [      Ports*8-1:0] col_flits;
  logic [      Ports*8-1:0] queue_flits;

  `include "syn/gate_reset.svh"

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

  // No packet is routed, so the status and the hint stay zero and each queue
  // count equals its column count, which also needs the routed counts to
  // leave reset as known zeros.
  task automatic check_outputs();
    expect_bits("status_o", status, '0, '1);
    expect_bits("global_hint_o", global_hint, '0, '1);
    expect_bits("queue_flits_o", queue_flits, col_flits, '1);
  endtask

endmodule
