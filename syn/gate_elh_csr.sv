// ============================================================================
// gate_elh_csr.sv : reset test of the elh_csr netlist
// ============================================================================

`timescale 1ns / 1ps

// Mid preset: 16 ports
module elh_csr_gate_tb;

  localparam int unsigned Ports = 16;
  localparam int unsigned PortCfgW = 21;
  localparam int unsigned RdReqW = 14;
  localparam int unsigned RdRspW = 9;
  localparam int unsigned IncW = 16;
  localparam int unsigned ErrStatusW = 78;
  localparam int unsigned MarkCfgW = 3 * 33;
  localparam int unsigned RunCycles = 24;
  localparam int unsigned AccessLimit = 200;

  // Register reset values of the specification
  localparam logic [77:0] PwrReset = {16'd4000, 16'd1024, 16'd1536, 16'd2560, 6'd8, 8'd24};
  localparam logic [17:0] ErrCfgReset = {5'd0, 8'd255, 5'd12};
  localparam logic [31:0] IdValue = 32'h454C_4801;
  localparam logic [31:0] PwrAwakeReset = 32'h0000_1808;
  localparam logic [15:0] CommitLimitReset = 16'd64;
  localparam int unsigned CommitPort = 3;

  // Valid bits of a table write and of every table read request
  localparam logic [511:0] WrValid = 512'h1 << 20;
  localparam logic [511:0] RdValid = {Ports{14'h2000}};

  // Fields of the APB request
  localparam int unsigned AddrLsb = 39;
  localparam int unsigned SelBit = 57;
  localparam int unsigned EnableBit = 56;

  logic                      pclk;
  logic                      presetn;
  logic [              57:0] apb_req;
  logic [              33:0] apb_rsp;
  logic [              14:0] own;
  logic [Ports*PortCfgW-1:0] port_cfg;
  logic [              27:0] adapt_cfg;
  logic [              15:0] commit_limit;
  logic [         Ports-1:0] commit_read;
  logic [              77:0] pwr_cfg;
  logic                      clk_force;
  logic [              20:0] tbl_wr;
  logic                      tbl_swap;
  logic [  Ports*RdReqW-1:0] tbl_rd_req;
  logic [              17:0] err_cfg;
  logic [               4:0] err_clear;
  logic [      MarkCfgW-1:0] mark_cfg;

  `include "syn/gate_reset.svh"

elh_csr u_dut (
      .pclk          (pclk),
      .presetn       (presetn),
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .own_o         (own),
      .port_cfg_o    (port_cfg),
      .adapt_cfg_o   (adapt_cfg),
      .commit_limit_o(commit_limit),
      .commit_read_o (commit_read),
      .commit_count_i({(Ports * 16) {1'b0}}),
      .commit_peak_i ({(Ports * 16) {1'b0}}),
      .pwr_cfg_o     (pwr_cfg),
      .clk_force_o   (clk_force),
      .tbl_wr_o      (tbl_wr),
      .tbl_swap_o    (tbl_swap),
      .tbl_rd_req_o  (tbl_rd_req),
      .tbl_rd_rsp_i  ({(Ports * RdRspW) {1'b0}}),
      .copy_busy_i   ({Ports{1'b0}}),
      .sweep_busy_i  ({Ports{1'b0}}),
      .cnt_inc_i     ({(Ports * IncW) {1'b0}}),
      .err_cfg_o     (err_cfg),
      .err_clear_o   (err_clear),
      .err_status_i  ({ErrStatusW{1'b0}}),
      .mark_cfg_o    (mark_cfg)
  );

  // Every setting at its reset value and no table operation or clear pulse.
  // ADAPT is only required to be known here, and its reset value is checked
  // against the register map by the register file testbench.
  task automatic check_outputs();
    expect_bits("own_o", own, '0, '1);
    expect_bits("port_cfg_o", port_cfg, '0, '1);
    expect_bits("adapt_cfg_o", adapt_cfg, adapt_cfg, '1);
    expect_bits("commit_limit_o", commit_limit, CommitLimitReset, '1);
    expect_bits("commit_read_o", commit_read, '0, ~(CheckW'(1) << CommitPort));
    expect_bits("pwr_cfg_o", pwr_cfg, PwrReset, '1);
    expect_bits("clk_force_o", clk_force, '0, '1);
    expect_bits("tbl_wr_o valid", tbl_wr, '0, WrValid);
    expect_bits("tbl_swap_o", tbl_swap, '0, '1);
    expect_bits("tbl_rd_req_o valid", tbl_rd_req, '0, RdValid);
    expect_bits("err_cfg_o", err_cfg, ErrCfgReset, '1);
    expect_bits("err_clear_o", err_clear, '0, '1);
    expect_bits("mark_cfg_o", mark_cfg, '0, '1);
  endtask

  // The COMMIT read pulses its port's bit in exactly one core cycle
  int commit_read_pulses = 0;

  always @(negedge clk) begin
    if (phase == "run") begin
      if (commit_read[CommitPort] === 1'b1) begin
        commit_read_pulses++;
      end else if (commit_read[CommitPort] !== 1'b0) begin
        errors++;
        $display("run cycle %0d: commit_read_o[%0d] is unknown", cycle, CommitPort);
      end
    end
  end

  // --------------------------------------------------------------------------
  // APB read
  // --------------------------------------------------------------------------
  task automatic apb_read_expect(string name, logic [15:0] addr, logic [31:0] expected);
    int waited;
    @(posedge pclk);
    #0.5 apb_req = '0;
    apb_req[SelBit] = 1'b1;
    apb_req[AddrLsb+:16] = addr;
    @(posedge pclk);
    #0.5 apb_req[EnableBit] = 1'b1;
    waited = 0;
    do begin
      @(posedge pclk);
      waited++;
    end while (apb_rsp[33] !== 1'b1 && waited < AccessLimit);
    if (apb_rsp[33] !== 1'b1) begin
      errors++;
      $display("read of %s: no PREADY within %0d pclk cycles", name, AccessLimit);
    end else if (apb_rsp[0] !== 1'b0 || apb_rsp[32:1] !== expected) begin
      errors++;
      $display("read of %s: PRDATA %h PSLVERR %b, expected %h without error", name, apb_rsp[32:1],
               apb_rsp[0], expected);
    end
    #0.5 apb_req = '0;
  endtask

  // --------------------------------------------------------------------------
  // APB clock and sequence
  // --------------------------------------------------------------------------
  initial begin
    pclk = 1'b0;
    forever #2 pclk = !pclk;
  end

  // After the idle cycles the first APB accesses after reset read the ID,
  // three settings and one committed count.
  initial begin
    verdict_holds++;
    apb_req = '0;
    presetn = 1'b0;

    // The core reset ends on a rising edge of pclk, so the APB reset is held
    // to the next one to keep the two apart.
    @(posedge rst_n);
    @(negedge pclk);
    @(posedge pclk);
    #0.5 presetn = 1'b1;

    wait_run();
    apb_read_expect("ID", 16'h0000, IdValue);
    apb_read_expect("PWR_AWAKE", 16'h080C, PwrAwakeReset);
    apb_read_expect("PWR_CLOCK", 16'h0810, 32'h0);
    apb_read_expect("ADAPT_LIMIT", 16'h0034, 32'(CommitLimitReset));
    apb_read_expect("COMMIT[3]", 16'h0300 + 16'(4 * CommitPort), 32'h0);
    repeat (4) @(posedge clk);
    if (commit_read_pulses != 1) begin
      errors++;
      $display("COMMIT[%0d] read: %0d sample pulses, expected 1", CommitPort, commit_read_pulses);
    end
    verdict_holds--;
  end

endmodule
