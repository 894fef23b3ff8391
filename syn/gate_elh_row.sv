// ============================================================================
// gate_elh_row.sv : reset test of the elh_row netlist
// ============================================================================

`timescale 1ns / 1ps

// Mid preset: 4 by 4 tiles, each input of the row feeding four tiles
module elh_row_gate_tb;

  localparam int unsigned T = 4;
  localparam int unsigned IFlitW = 281;
  localparam int unsigned CrdW = 4;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 20;

  // Valid bit of every one of the T x T credit returns
  localparam logic [127:0] CrdValid = 128'h8888_8888_8888_8888;

  logic                   clk;
  logic                   rst_n;
  logic  [  T*T*CrdW-1:0] in_crd;
  logic  [       T*T-1:0] tile_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [T*T*IFlitW-1:0] tile_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [       T*T-1:0] tile_early;
  int                     errors;
  int                     cycle;
  string                  phase;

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

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Fields qualified by a valid bit are outside care, as they are not reset
  // and mean nothing while it is low. A bit inside care that is X fails.
  task automatic expect_bits(string name, logic [127:0] actual, logic [127:0] expected,
                             logic [127:0] care);
    if ((actual & care) !== (expected & care) || (^(actual & care)) === 1'bx) begin
      errors++;
      if (errors <= 10) begin
        $display("%s cycle %0d: %s is %h, expected %h", phase, cycle, name, actual & care,
                 expected & care);
      end
    end
  endtask

  // Nothing to carry, so no flit, no early warning and no credit return
  task automatic check_outputs();
    expect_bits("in_crd_o valid", 128'(in_crd), '0, CrdValid);
    expect_bits("tile_valid_o", 128'(tile_valid), '0, '1);
    expect_bits("tile_early_o", 128'(tile_early), '0, '1);
  endtask

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Every flop starts at X. The tile flit payload is not reset and is left
  // out, as it means nothing while tile_valid_o is low.
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    phase  = "reset";
    for (cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (cycle > 0) check_outputs();
    end
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    phase = "run";

    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_outputs();
    end

    if (errors == 0) begin
      $display("PASS gate_reset");
    end else begin
      $display("FAIL gate_reset: %0d wrong or unknown control outputs", errors);
    end
    $finish;
  end

endmodule
