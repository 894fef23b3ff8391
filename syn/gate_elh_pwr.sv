// ============================================================================
// gate_elh_pwr.sv : reset test of the elh_pwr netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_pwr_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned PwrCfgW = 78;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned SelW = 7;
  localparam int unsigned RunCycles = 20;

  // Sleep state of a port that has requested sleep and has no acknowledge
  localparam logic [1:0] SleepEntering = 2'd1;

  logic [  Ports-1:0] sleep_req;
  logic [  Ports-1:0] block;
  logic [2*Ports-1:0] sleep;
  logic [  Ports-1:0] shed;
  logic [  Ports-1:0] class_awake;

  `include "syn/gate_reset.svh"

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

  // Known in every cycle, and every port entering sleep by the last one
  task automatic check_outputs();
    expect_bits("out_sleep_req_o", sleep_req, sleep_req, '1);
    expect_bits("block_o", block, block, '1);
    expect_bits("sleep_o", sleep, sleep, '1);
    expect_bits("shed_o", shed, shed, '1);
    expect_bits("class_awake_o", class_awake, class_awake, '1);
    if (phase == "run" && cycle == RunCycles - 1) begin
      expect_bits("out_sleep_req_o settled", sleep_req, {Ports{1'b1}}, '1);
      expect_bits("block_o settled", block, {Ports{1'b1}}, '1);
      expect_bits("sleep_o settled", sleep, {Ports{SleepEntering}}, '1);
      expect_bits("shed_o settled", shed, '0, '1);
      expect_bits("class_awake_o settled", class_awake, {Ports{1'b1}}, '1);
    end
  endtask

endmodule
