// ============================================================================
// gate_elh_sub.sv : reset test of the elh_sub netlist
// ============================================================================

`timescale 1ns / 1ps

// Formal preset: 2 by 2 tiles, so two inputs and two channels
module elh_sub_gate_tb;

  localparam int unsigned T = 2;
  localparam int unsigned IFlitW = 89;
  localparam int unsigned CrdW = 4;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 20;

  // Valid bit of every credit return
  localparam logic [127:0] CrdValid = 128'h88;

  logic                 clk;
  logic                 rst_n;
  logic  [  T*CrdW-1:0] in_crd;
  logic  [       T-1:0] ch_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [T*IFlitW-1:0] ch_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [       T-1:0] clk_on;
  int                   errors;
  int                   cycle;
  string                phase;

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

  // Empty buffers return no credit, send nothing and keep their clocks off
  task automatic check_outputs();
    expect_bits("in_crd_o valid", 128'(in_crd), '0, CrdValid);
    expect_bits("ch_valid_o", 128'(ch_valid), '0, '1);
    expect_bits("rowbuf_clk_on_o", 128'(clk_on), '0, '1);
  endtask

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Every flop starts at X. The channel flit payload is not reset and is
  // left out, as it means nothing while ch_valid_o is low.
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
