// ============================================================================
// gate_elh_col.sv : reset test of the elh_col netlist
// ============================================================================

`timescale 1ns / 1ps

// Formal preset: 2 by 2 tiles, so two column channels
module elh_col_gate_tb;

  localparam int unsigned T = 2;
  localparam int unsigned IFlitW = 90;
  localparam int unsigned FlitW = 70;
  localparam int unsigned CrdW = 4;
  localparam int unsigned RunCycles = 20;

  // Valid bit of every credit return
  localparam logic [127:0] CrdValid = 128'h88;

  logic [T*CrdW-1:0] ch_crd;
  logic              grant_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ FlitW-1:0] grant_flit;
  logic              grant_src;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       7:0] occupancy;
  logic              busy;
  logic [       7:0] vc_queued;
  logic [     T-1:0] clk_on;

  `include "syn/gate_reset.svh"

  // Idle inputs: no VC held, every VC with credit downstream as both sides
  // start empty, egress ready, gating enabled
  elh_col u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .gate_en_i      (1'b1),
      .ch_valid_i     ({T{1'b0}}),
      .ch_flit_i      ({(T * IFlitW) {1'b0}}),
      .ch_crd_o       (ch_crd),
      .grant_valid_o  (grant_valid),
      .grant_flit_o   (grant_flit),
      .grant_src_o    (grant_src),
      .vc_held_i      (8'd0),
      .vc_owner_i     (8'd0),
      .vc_credit_ok_i (8'hff),
      .egress_ready_i (1'b1),
      .occupancy_o    (occupancy),
      .busy_o         (busy),
      .vc_queued_o    (vc_queued),
      .colbuf_clk_on_o(clk_on)
  );

  // Empty column buffers grant nothing, hold nothing and keep their clocks
  // off. The grant flit and its source are not reset and are left out, as
  // they mean nothing while grant_valid_o is low.
  task automatic check_outputs();
    expect_bits("ch_crd_o valid", ch_crd, '0, CrdValid);
    expect_bits("grant_valid_o", grant_valid, '0, '1);
    expect_bits("occupancy_o", occupancy, '0, '1);
    expect_bits("busy_o", busy, '0, '1);
    expect_bits("vc_queued_o", vc_queued, '0, '1);
    expect_bits("colbuf_clk_on_o", clk_on, '0, '1);
  endtask

endmodule
