// ============================================================================
// gate_elh_out_port.sv : reset test of the elh_out_port netlist
// ============================================================================

`timescale 1ns / 1ps

module elh_out_port_gate_tb;

  localparam int unsigned FlitW = 262;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 20;

  logic             clk;
  logic             rst_n;
  logic [FlitW-1:0] grant_flit;
  logic [      7:0] vc_held;
  logic [     15:0] vc_owner;
  logic [      7:0] vc_credit_ok;
  logic             egress_ready;
  logic             out_valid;
  logic             sent;
  logic             sent_tail;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FlitW-1:0] out_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             in_crd_valid;
  logic [      2:0] in_crd_vc;
  logic [      2:0] in_hint;
  logic [      9:0] status;
  logic             drained;
  int               errors;
  logic [     53:0] control;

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
      .drained_o      (drained)
  );

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Every flop starts at X. The flit payload is not reset and is left out of
  // the check, as it means nothing while out_valid is low.
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.5 rst_n = 1'b1;

    repeat (RunCycles) begin
      @(negedge clk);
      // A reduction is X exactly when some bit is X or Z.
      control = {
        vc_held,
        vc_owner,
        vc_credit_ok,
        egress_ready,
        out_valid,
        sent,
        sent_tail,
        in_crd_valid,
        in_crd_vc,
        in_hint,
        status,
        drained
      };
      if ((^control) === 1'bx) begin
        errors++;
        $display("cycle %0t: unknown control output", $time);
      end
    end

    if (errors == 0) begin
      $display("PASS gate_reset");
    end else begin
      $display("FAIL gate_reset: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
