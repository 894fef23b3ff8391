// ============================================================================
// gate_elh_status.sv : reset test of the elh_status netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_status_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned StatusW = 10;
  localparam int unsigned SelW = 7;
  localparam int unsigned CostW = 34;
  localparam int unsigned CountW = 16;
  localparam int unsigned RunCycles = 20;

  // Register reset value of ADAPT, as the register file drives it
  localparam logic [27:0] AdaptReset = {4'd2, 8'd1, 8'd2, 8'd6};

  // Register reset value of ADAPT_LIMIT at 16 ports
  localparam logic [CountW-1:0] LimitReset = 16'd64;

  // Fields of a status word of 0 under the reset ADAPT: full clear, awake,
  // hold_clear, restore clear, cost 0, divert_limit 1, hold_limit 1
  localparam logic [CostW-1:0] CostReset = {1'b0, 1'b1, 1'b1, 1'b0, 10'd0, 10'd1, 10'd1};

  logic [ Ports*CostW-1:0] cost;
  logic [             2:0] global_hint;
  logic [Ports*CountW-1:0] count;
  logic [Ports*CountW-1:0] peak;
  logic [     Ports*8-1:0] queue_flits;

  `include "syn/gate_reset.svh"

elh_status u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_cfg_i    ({(Ports * PortCfgW) {1'b0}}),
      .adapt_cfg_i   (AdaptReset),
      .status_i      ({(Ports * StatusW) {1'b0}}),
      .commit_i      ({(Ports * SelW) {1'b0}}),
      .release_i     ({(Ports * SelW) {1'b0}}),
      .flit_granted_i(16'd0),
      .commit_limit_i(LimitReset),
      .commit_read_i (16'd0),
      .cost_o        (cost),
      .global_hint_o (global_hint),
      .count_o       (count),
      .peak_o        (peak),
      .queue_flits_o (queue_flits)
  );

  // No flit is committed, so the hint, every committed count, peak and queue
  // count stay known zeros. Every status word is 0 under the reset ADAPT and
  // every count below the limit, so the cost fields keep their reset value
  // in and after reset.
  task automatic check_outputs();
    for (int port = 0; port < Ports; port++) begin
      expect_bits($sformatf("cost_o[%0d]", port), cost[port*CostW+:CostW], CostReset, '1);
    end
    expect_bits("global_hint_o", global_hint, '0, '1);
    expect_bits("count_o", count, '0, '1);
    expect_bits("peak_o", peak, '0, '1);
    expect_bits("queue_flits_o", queue_flits, '0, '1);
  endtask

endmodule
