// ============================================================================
// gate_elh_row.sv : reset test of the elh_row netlist
// ============================================================================

`timescale 1ns / 1ps

// Formal preset: 2 by 2 tiles, each input of the row feeding two tiles
module elh_row_gate_tb;

  localparam int unsigned T = 2;
  localparam int unsigned IFlitW = 90;
  localparam int unsigned CrdW = 4;
  localparam int unsigned RunCycles = 20;

  // Valid bit of every one of the T x T credit returns
  localparam logic [127:0] CrdValid = 128'h8888;

  logic [  T*T*CrdW-1:0] in_crd;
  logic [       T*T-1:0] tile_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [T*T*IFlitW-1:0] tile_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       T*T-1:0] tile_early;

  `include "syn/gate_reset.svh"

elh_row u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid_i  ({T{1'b0}}),
      .in_flit_i   ({(T * IFlitW) {1'b0}}),
      .in_crd_o    (in_crd),
      .tile_valid_o(tile_valid),
      .tile_flit_o (tile_flit),
      .tile_early_o(tile_early),
      .tile_crd_i  ({(T * T * CrdW) {1'b0}})
  );

  // Nothing to carry, so no flit, no early warning and no credit return. The
  // tile flit payload is not reset and is left out, as it means nothing
  // while tile_valid_o is low.
  task automatic check_outputs();
    expect_bits("in_crd_o valid", in_crd, '0, CrdValid);
    expect_bits("tile_valid_o", tile_valid, '0, '1);
    expect_bits("tile_early_o", tile_early, '0, '1);
  endtask

endmodule
