// ============================================================================
// gate_elh_in_port.sv : reset test of the elh_in_port netlist
// ============================================================================

`timescale 1ns / 1ps

// Formal preset: 4 ports, 5 groups, four banks of 6 flits
module elh_in_port_gate_tb;

  localparam int unsigned Ports = 4;
  localparam int unsigned Groups = 5;
  localparam int unsigned Banks = 4;
  localparam int unsigned FlitW = 70;
  localparam int unsigned RowFlitW = 90;
  localparam int unsigned EventW = 41;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned CostW = 33;
  localparam int unsigned RunCycles = 64;
  localparam int unsigned Queues = 16;

  // The table sweep runs for groups - 1 cycles from the release of reset
  localparam int unsigned SweepCycles = Groups - 1;

  // Event flags: the eleven counts and drops, and route_bad. The level bit
  // below route_bad is qualified by it.
  localparam logic [127:0] EventFlags = (128'h7ff << 30) | (128'h1 << 20);

  // Register reset values, as the register file drives them
  localparam logic [77:0] PwrReset = {16'd4000, 16'd1024, 16'd1536, 16'd2560, 6'd8, 8'd24};

  // Cost fields of an idle awake port under the reset ADAPT, as the status
  // network broadcasts them from reset: awake, hold_clear, restore, cost 0,
  // divert_limit 1, hold_limit 1
  localparam logic [CostW-1:0] CostReset = {1'b1, 1'b1, 1'b0, 10'd0, 10'd1, 10'd1};

  logic                in_ready;
  logic [         3:0] crd;
  logic [         8:0] tbl_rd_rsp;
  logic                copy_busy;
  logic                sweep_busy;
  logic [   Banks-1:0] bank_awake;
  logic [         6:0] sel;
  logic                restore;
  logic                row_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RowFlitW-1:0] row_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  EventW-1:0] event_out;
  logic [         7:0] scan;

  `include "syn/gate_reset.svh"

elh_in_port u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (1'b0),
      .in_ready_o   (in_ready),
      .in_flit_i    ({FlitW{1'b0}}),
      .crd_o        (crd),
      .own_i        (15'd0),
      .port_cfg_i   ({(Ports * PortCfgW) {1'b0}}),
      .tbl_wr_i     (21'd0),
      .tbl_swap_i   (1'b0),
      .tbl_rd_req_i (14'd0),
      .tbl_rd_rsp_o (tbl_rd_rsp),
      .copy_busy_o  (copy_busy),
      .sweep_busy_o (sweep_busy),
      .cost_i       ({Ports{CostReset}}),
      .pwr_cfg_i    (PwrReset),
      .class_awake_i(16'hffff),
      .bank_awake_o (bank_awake),
      .sel_o        (sel),
      .restore_o    (restore),
      .row_valid_o  (row_valid),
      .row_flit_o   (row_flit),
      .row_crd_i    (8'd0),
      .event_o      (event_out),
      .scan_o       (scan)
  );

  // Valid, copy, restore and event outputs are low in every cycle with idle
  // inputs. Fields qualified by a valid bit or an event flag are left out,
  // and so is the row flit payload, as it means nothing while row_valid_o is
  // low.
  //
  // The sweep starts with the first cycle after the release, and no clock
  // edge falls between the release and that cycle, so sweep_busy_o is
  // already high in reset. in_ready_o is registered, so it rises one cycle
  // after the sweep ends.
  //
  // Every bank is awake when reset ends. Shutting one down would leave 18
  // flits against the margin of 24 plus a packet, so all four stay awake.
  //
  // The queue scan reports one cycle late. With every queue empty it steps
  // in every cycle, from queue (0, 0) after the release, and never waits.
  task automatic check_outputs();
    logic       sweeping;
    logic [3:0] scanned;
    sweeping = phase == "reset" || cycle < SweepCycles;
    scanned  = 4'((cycle - 1) % Queues);
    expect_bits("scan_o waiting", scan, '0, 128'h80);
    expect_bits("scan_o step", scan, {phase == "run" && cycle > 0, 6'd0}, 128'h40);
    if (phase == "run" && cycle > 0) begin
      expect_bits("scan_o queue", scan, {2'b00, scanned[3:1], 2'b00, scanned[0]}, 128'h3f);
    end
    expect_bits("crd_o valid", crd, '0, 128'h8);
    expect_bits("tbl_rd_rsp_o valid", tbl_rd_rsp, '0, 128'h100);
    expect_bits("copy_busy_o", copy_busy, '0, '1);
    expect_bits("sel_o valid", sel, '0, 128'h40);
    expect_bits("restore_o", restore, '0, '1);
    expect_bits("row_valid_o", row_valid, '0, '1);
    expect_bits("event_o flags", event_out, '0, EventFlags);
    expect_bits("sweep_busy_o", sweep_busy, sweeping, '1);
    expect_bits("in_ready_o", in_ready, phase == "run" && cycle > SweepCycles, '1);
    expect_bits("bank_awake_o", bank_awake, {Banks{1'b1}}, '1);
  endtask

endmodule
