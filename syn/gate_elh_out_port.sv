// ============================================================================
// gate_elh_out_port.sv : reset test of the elh_out_port netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_out_port_gate_tb;

  localparam int unsigned FlitW = 262;
  localparam int unsigned RunCycles = 20;

  logic [FlitW-1:0] grant_flit;
  logic [      7:0] vc_held;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     15:0] vc_owner;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      7:0] vc_credit_ok;
  logic             egress_ready;
  logic             out_valid;
  logic             sent;
  logic             sent_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FlitW-1:0] out_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             in_crd_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      2:0] in_crd_vc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      2:0] in_hint;
  logic [      9:0] status;
  logic             drained;
  logic [      7:0] queue;
  logic             mark;
  logic [     23:0] draw;
  logic             marked;

  `include "syn/gate_reset.svh"

  // Idle inputs
  assign grant_flit = '0;

  elh_out_port u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_valid_i  (1'b0),
      .grant_flit_i   (grant_flit),
      .grant_src_i    (2'd0),
      .vc_held_o      (vc_held),
      .vc_owner_o     (vc_owner),
      .vc_credit_ok_o (vc_credit_ok),
      .egress_ready_o (egress_ready),
      .col_occupancy_i(8'd0),
      .allowance_i    (9'd0),
      .out_valid_o    (out_valid),
      .out_ready_i    (1'b1),
      .out_flit_o     (out_flit),
      .out_crd_valid_i(1'b0),
      .out_crd_vc_i   (3'd0),
      .out_hint_i     (3'd0),
      .sent_o         (sent),
      .sent_tail_o    (sent_tail),
      .block_i        (1'b0),
      .sleep_i        (2'd0),
      .shed_i         (1'b0),
      .in_crd_i       (4'd0),
      .hint_i         (3'd0),
      .in_crd_valid_o (in_crd_valid),
      .in_crd_vc_o    (in_crd_vc),
      .in_hint_o      (in_hint),
      .status_o       (status),
      .drained_o      (drained),
      .col_flits_i    (8'd0),
      .mark_cfg_i     ('0),
      .queue_o        (queue),
      .mark_o         (mark),
      .draw_o         (draw),
      .marked_o       (marked)
  );

  // Nothing granted or held. Both sides of the credit loop start empty, so
  // every VC may send, and the empty egress FIFO is ready and drained. The
  // status word of an awake, unshed port without backlog or hint is 0. The
  // flit payload, the VC owners and the VC of a credit return are qualified
  // by out_valid_o, vc_held_o and in_crd_valid_o and are left out.
  task automatic check_outputs();
    expect_bits("vc_held_o", vc_held, '0, '1);
    expect_bits("vc_credit_ok_o", vc_credit_ok, 64'hff, '1);
    expect_bits("egress_ready_o", egress_ready, 64'd1, '1);
    expect_bits("out_valid_o", out_valid, '0, '1);
    expect_bits("sent_o", sent, '0, '1);
    expect_bits("sent_tail_o", sent_tail, '0, '1);
    expect_bits("in_crd_valid_o", in_crd_valid, '0, '1);
    expect_bits("in_hint_o", in_hint, '0, '1);
    expect_bits("status_o", status, '0, '1);
    expect_bits("drained_o", drained, 64'd1, '1);
    expect_bits("queue_o", queue, '0, '1);
    expect_bits("mark_o", mark, '0, '1);
    expect_bits("marked_o", marked, '0, '1);
    // The draw runs freely from its seed, so only its being known is checked
    expect_bits("draw_o", draw, draw, '1);
  endtask

endmodule
