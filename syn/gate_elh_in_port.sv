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
  localparam int unsigned RowFlitW = 89;
  localparam int unsigned EventW = 41;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned StatusW = 10;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 64;

  // The table sweep takes groups - 1 cycles from the release of reset, and
  // in_ready may rise a few cycles after it for the pipeline.
  localparam int unsigned ReadyBy = Groups - 1 + 4;

  // Event flags: the eleven counts and drops, and route_bad. The level bit
  // below route_bad is qualified by it.
  localparam logic [127:0] EventFlags = (128'h7ff << 30) | (128'h1 << 20);

  // Register reset values, as the register file drives them
  localparam logic [27:0] AdaptReset = {4'd1, 8'd1, 8'd1, 8'd24};
  localparam logic [77:0] PwrReset = {16'd4000, 16'd1024, 16'd1536, 16'd2560, 6'd8, 8'd24};

  logic                 clk;
  logic                 rst_n;
  logic                 in_ready;
  logic  [         3:0] crd;
  logic  [         8:0] tbl_rd_rsp;
  logic                 copy_busy;
  logic                 sweep_busy;
  logic  [   Banks-1:0] bank_awake;
  logic  [         6:0] sel;
  logic                 row_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [RowFlitW-1:0] row_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [  EventW-1:0] event_out;
  int                   errors;
  int                   cycle;
  string                phase;
  bit                   ready_seen;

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
      .status_i     ({(Ports * StatusW) {1'b0}}),
      .adapt_cfg_i  (AdaptReset),
      .pwr_cfg_i    (PwrReset),
      .class_awake_i(16'hffff),
      .bank_awake_o (bank_awake),
      .sel_o        (sel),
      .row_valid_o  (row_valid),
      .row_flit_o   (row_flit),
      .row_crd_i    (8'd0),
      .event_o      (event_out)
  );

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Fields qualified by a valid bit or an event flag are outside care, as
  // they are not reset and mean nothing while it is low. A bit inside care
  // that is X fails.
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

  // Valid, busy and event outputs are low in every cycle with idle inputs.
  // in_ready is low in reset and during the sweep, then high for good.
  task automatic check_outputs(bit in_reset);
    expect_bits("crd_o valid", 128'(crd), '0, 128'h8);
    expect_bits("tbl_rd_rsp_o valid", 128'(tbl_rd_rsp), '0, 128'h100);
    expect_bits("copy_busy_o", 128'(copy_busy), '0, '1);
    expect_bits("sel_o valid", 128'(sel), '0, 128'h40);
    expect_bits("row_valid_o", 128'(row_valid), '0, '1);
    expect_bits("event_o flags", 128'(event_out), '0, EventFlags);
    expect_bits("in_ready_o", 128'(in_ready), 128'(ready_seen), '1);
    expect_bits("sweep_busy_o", 128'(sweep_busy), 128'(sweep_busy), '1);
    if (in_ready && sweep_busy) begin
      errors++;
      $display("cycle %0d: in_ready_o high during the sweep", cycle);
    end
    if (!in_reset && cycle == 0) begin
      expect_bits("sweep_busy_o at release", 128'(sweep_busy), 128'd1, '1);
    end
    if (!in_reset && cycle >= ReadyBy) begin
      expect_bits("in_ready_o after the sweep", 128'(in_ready), 128'd1, '1);
      expect_bits("sweep_busy_o after the sweep", 128'(sweep_busy), '0, '1);
    end

    // At least one bank stays awake. At the reset margin of 24 flits every
    // bank of 6 flits is needed, so all four wake.
    expect_bits("bank_awake_o", 128'(bank_awake), 128'(bank_awake), '1);
    if (bank_awake === '0) begin
      errors++;
      $display("cycle %0d: every bank shut down", cycle);
    end
    if (!in_reset && cycle == RunCycles - 1) begin
      expect_bits("bank_awake_o settled", 128'(bank_awake), 128'hf, '1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  // Every flop starts at X. The row flit payload is not reset and is left
  // out, as it means nothing while row_valid_o is low.
  initial begin
    errors     = 0;
    ready_seen = 1'b0;
    rst_n      = 1'b0;
    phase      = "reset";
    for (cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (cycle > 0) check_outputs(1'b1);
    end
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    phase = "run";

    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if (in_ready === 1'b1) ready_seen = 1'b1;
      check_outputs(1'b0);
    end

    if (errors == 0) begin
      $display("PASS gate_reset");
    end else begin
      $display("FAIL gate_reset: %0d wrong or unknown control outputs", errors);
    end
    $finish;
  end

endmodule
