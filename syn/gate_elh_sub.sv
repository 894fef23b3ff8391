// ============================================================================
// gate_elh_sub.sv : reset test of the elh_sub netlist
// ============================================================================

`timescale 1ns / 1ps

// Formal preset: 2 by 2 tiles, so two inputs and two channels
module elh_sub_gate_tb;

  localparam int unsigned T = 2;
  localparam int unsigned IFlitW = 90;
  localparam int unsigned CrdW = 4;
  localparam int unsigned RunCycles = 20;

  // Valid bit of every credit return
  localparam logic [127:0] CrdValid = 128'h88;

  logic [  T*CrdW-1:0] in_crd;
  logic [       T-1:0] ch_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [T*IFlitW-1:0] ch_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       T-1:0] clk_on;

  `include "syn/gate_reset.svh"

  // Idle inputs with gating enabled, as the top level drives it at reset
  elh_sub u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .gate_en_i      (1'b1),
      .in_valid_i     ({T{1'b0}}),
      .in_flit_i      ({(T * IFlitW) {1'b0}}),
      .in_early_i     ({T{1'b0}}),
      .in_crd_o       (in_crd),
      .ch_valid_o     (ch_valid),
      .ch_flit_o      (ch_flit),
      .ch_crd_i       ({(T * CrdW) {1'b0}}),
      .rowbuf_clk_on_o(clk_on)
  );

  // Empty buffers return no credit, send nothing and keep their clocks off.
  // The channel flit payload is not reset and is left out, as it means
  // nothing while ch_valid_o is low.
  task automatic check_outputs();
    expect_bits("in_crd_o valid", in_crd, '0, CrdValid);
    expect_bits("ch_valid_o", ch_valid, '0, '1);
    expect_bits("rowbuf_clk_on_o", clk_on, '0, '1);
  endtask

endmodule
