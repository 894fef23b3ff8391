// ============================================================================
// gate_elh_pwr.sv : reset test of the elh_pwr netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_pwr_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned Classes = 16;
  localparam int unsigned PwrCfgW = 78;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned SelW = 7;

  // Table sweep of the mid preset (groups - 1) and the idle time at reset
  localparam int unsigned SweepCycles = 512;
  localparam int unsigned IdleTime = 4000;
  localparam int unsigned RequestCycle = SweepCycles + IdleTime;
  localparam int unsigned RunCycles = RequestCycle + 16;

  // Register reset values of the specification
  localparam logic [PwrCfgW-1:0] PwrReset = {
    16'(IdleTime), 16'd1024, 16'd1536, 16'd2560, 6'd8, 8'd24
  };

  localparam logic [1:0] SleepAwake = 2'd0;
  localparam logic [1:0] SleepEntering = 2'd1;

  logic               sweep_busy;
  logic [  Ports-1:0] sleep_req;
  logic [  Ports-1:0] block;
  logic [2*Ports-1:0] sleep;
  logic [  Ports-1:0] shed;
  logic [Classes-1:0] class_awake;

  `include "syn/gate_reset.svh"

  // Sweep in reset and in the first run cycles, as the input ports report it
  initial begin
    sweep_busy = 1'b1;
    @(posedge rst_n);
    repeat (SweepCycles) @(posedge clk);
    #0.5 sweep_busy = 1'b0;
  end

  // Settings at reset, every port unused, drained and idle, and a link layer
  // that never acknowledges
  elh_pwr u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pwr_cfg_i      (PwrReset),
      .own_i          (15'd0),
      .port_cfg_i     ({(Ports * PortCfgW) {1'b0}}),
      .sweep_busy_i   (sweep_busy),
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

  // The idle count is held during the sweep, so every port is quiet for
  // exactly the idle time from the first cycle after it and requests sleep
  // from the next cycle on. With no acknowledge the lane then stays in
  // SleepEntering, whose grants are blocked. No port is global, so no port
  // is shed, and no class is shed because that would leave fewer global
  // ports unshed than the minimum of 8.
  task automatic check_outputs();
    logic requesting;
    requesting = phase == "run" && cycle >= RequestCycle;
    expect_bits("out_sleep_req_o", sleep_req, {Ports{requesting}}, '1);
    expect_bits("block_o", block, {Ports{requesting}}, '1);
    expect_bits("sleep_o", sleep, {Ports{requesting ? SleepEntering : SleepAwake}}, '1);
    expect_bits("shed_o", shed, '0, '1);
    expect_bits("class_awake_o", class_awake, {Classes{1'b1}}, '1);
  endtask

endmodule
