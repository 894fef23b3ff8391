// ============================================================================
// gate_elh_col.sv : reset test of the elh_col netlist
// ============================================================================

`timescale 1ns / 1ps

// Formal preset: 2 by 2 tiles, so two column channels
module elh_col_gate_tb;

  localparam int unsigned T = 2;
  localparam int unsigned IFlitW = 89;
  localparam int unsigned FlitW = 70;
  localparam int unsigned CrdW = 4;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 20;

  // Valid bit of every credit return
  localparam logic [127:0] CrdValid = 128'h88;

  logic               clk;
  logic               rst_n;
  logic  [T*CrdW-1:0] ch_crd;
  logic               grant_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ FlitW-1:0] grant_flit;
  logic               grant_src;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [       7:0] occupancy;
  logic               busy;
  logic  [       7:0] vc_queued;
  logic  [     T-1:0] clk_on;
  int                 errors;
  int                 cycle;
  string              phase;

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

  // Empty column buffers grant nothing, hold nothing and keep their clocks off
  task automatic check_outputs();
    expect_bits("ch_crd_o valid", 128'(ch_crd), '0, CrdValid);
    expect_bits("grant_valid_o", 128'(grant_valid), '0, '1);
    expect_bits("occupancy_o", 128'(occupancy), '0, '1);
    expect_bits("busy_o", 128'(busy), '0, '1);
    expect_bits("vc_queued_o", 128'(vc_queued), '0, '1);
    expect_bits("colbuf_clk_on_o", 128'(clk_on), '0, '1);
  endtask

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Every flop starts at X. The grant flit and its source are not reset
  // and are left out, as they mean nothing while grant_valid_o is low.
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
