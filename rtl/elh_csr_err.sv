// ============================================================================
// elh_csr_err.sv : error block registers of the register file
// ============================================================================

module elh_csr_err (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                 [elh_pkg::ApbAddrWidth-1:0] addr_i,
    input  logic                                             write_i,
    input  logic                 [elh_pkg::ApbDataWidth-1:0] wdata_i,
    input  logic                                             commit_i,
    output logic                                             hit_o,
    output logic                                             err_o,
    output logic                 [elh_pkg::ApbDataWidth-1:0] rdata_o,
    output elh_pkg::err_cfg_t                                err_cfg_o,
    output logic                 [   elh_pkg::NumCauses-1:0] err_clear_o,
    input  elh_pkg::err_status_t                             err_status_i
);

  import elh_pkg::*;

  localparam int unsigned AddrW = ApbAddrWidth;
  localparam int unsigned DataW = ApbDataWidth;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [AddrW-1:0] AddrIrqStatus = 16'h0A00;
  localparam logic [AddrW-1:0] AddrIrqEnable = 16'h0A04;
  localparam logic [AddrW-1:0] AddrWdCfg = 16'h0A08;
  localparam logic [AddrW-1:0] AddrEccCapture = 16'h0A10;
  localparam logic [AddrW-1:0] AddrDbeCapture = 16'h0A14;
  localparam logic [AddrW-1:0] AddrRouteCapt = 16'h0A18;
  localparam logic [AddrW-1:0] AddrRouteDest = 16'h0A1C;
  localparam logic [AddrW-1:0] AddrWdCapture = 16'h0A20;

  localparam int unsigned WdLimitLsb = 0;
  localparam int unsigned WdShiftLsb = 8;
  localparam int unsigned CapturePortLsb = 8;
  localparam int unsigned CaptureBankLsb = 16;
  localparam int unsigned CaptureAddrLsb = 24;
  localparam int unsigned CaptureVcLsb = 16;
  localparam int unsigned CaptureColumnLsb = 24;
  localparam int unsigned RouteLevelBit = 1;
  localparam int unsigned CaptureQueueBit = 1;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  err_cfg_t err_cfg_q;
  logic     wr_irq_status;
  logic     wr_irq_enable;
  logic     wr_wd_cfg;

  function automatic logic [DataW-1:0] ecc_word(ecc_capture_t capture);
    logic [DataW-1:0] word;
    word = '0;
    word[0] = capture.valid;
    word[CapturePortLsb+:PortWidth] = capture.port;
    word[CaptureBankLsb+:$bits(capture.bank)] = capture.bank;
    word[CaptureAddrLsb+:$bits(capture.addr)] = capture.addr;
    return word;
  endfunction

  always_comb begin
    hit_o         = 1'b1;
    err_o         = 1'b0;
    rdata_o       = '0;
    wr_irq_status = 1'b0;
    wr_irq_enable = 1'b0;
    wr_wd_cfg     = 1'b0;

    unique case (addr_i)
      AddrIrqStatus: begin
        wr_irq_status = write_i;
        rdata_o[NumCauses-1:0] = err_status_i.cause;
      end
      AddrIrqEnable: begin
        wr_irq_enable = write_i;
        rdata_o[NumCauses-1:0] = err_cfg_q.irq_enable;
      end
      AddrWdCfg: begin
        wr_wd_cfg = write_i;
        rdata_o[WdLimitLsb+:WdLimitWidth] = err_cfg_q.wd_limit;
        rdata_o[WdShiftLsb+:WdShiftWidth] = err_cfg_q.wd_shift;
      end
      AddrEccCapture: begin
        err_o   = write_i;
        rdata_o = ecc_word(err_status_i.corrected);
      end
      AddrDbeCapture: begin
        err_o   = write_i;
        rdata_o = ecc_word(err_status_i.uncorrected);
      end
      AddrRouteCapt: begin
        err_o = write_i;
        rdata_o[0] = err_status_i.route.valid;
        rdata_o[RouteLevelBit] = err_status_i.route.level;
        rdata_o[CapturePortLsb+:PortWidth] = err_status_i.route.port;
      end
      AddrRouteDest: begin
        err_o = write_i;
        rdata_o[HdrEndpointLsb+:EndpointWidth] = err_status_i.route.endpoint;
        rdata_o[HdrRouterLsb+:RouterWidth] = err_status_i.route.router;
        rdata_o[HdrGroupLsb+:GroupWidth] = err_status_i.route.group;
      end
      AddrWdCapture: begin
        err_o = write_i;
        rdata_o[0] = err_status_i.watchdog.valid;
        rdata_o[CaptureQueueBit] = err_status_i.watchdog.input_queue;
        rdata_o[CapturePortLsb+:PortWidth] = err_status_i.watchdog.port;
        rdata_o[CaptureVcLsb+:VcWidth] = err_status_i.watchdog.vc;
        rdata_o[CaptureColumnLsb+:ColumnWidth] = err_status_i.watchdog.column;
      end
      default: hit_o = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Settings and clear pulses
  // --------------------------------------------------------------------------
  logic [NumCauses-1:0] err_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_cfg_q   <= ErrCfgReset;
      err_clear_q <= '0;
    end else begin
      err_clear_q <= '0;
      if (commit_i && wr_irq_status) begin
        err_clear_q <= wdata_i[NumCauses-1:0];
      end
      if (commit_i && wr_irq_enable) begin
        err_cfg_q.irq_enable <= wdata_i[NumCauses-1:0];
      end
      if (commit_i && wr_wd_cfg) begin
        err_cfg_q.wd_limit <= wdata_i[WdLimitLsb+:WdLimitWidth];
        err_cfg_q.wd_shift <= wdata_i[WdShiftLsb+:WdShiftWidth];
      end
    end
  end

  assign err_cfg_o   = err_cfg_q;
  assign err_clear_o = err_clear_q;

  // Only the fields of a write are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wdata;
  assign unused_wdata = ^wdata_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_clear_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n) err_clear_o != '0 |-> $past(
      commit_i && write_i && addr_i == AddrIrqStatus
  ));
  a_clear_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) err_clear_o != '0 |=> err_clear_o == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
