// ============================================================================
// tb_csr.sv : register file, counters and APB bridge testbench
// ============================================================================

module tb_csr;

  import elh_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned P = Cfg.num_ports;
  localparam int unsigned GroupEntries = Cfg.num_groups - 1;
  localparam int unsigned RouterEntries = Cfg.routers_per_group;
  localparam int unsigned EndpointEntries = Cfg.endpoints_per_router;
  // The stand-in sweep lasts at least 256 cycles, so that accesses fit inside
  // it on the formal preset as well.
  localparam int unsigned SweepCycles = Cfg.num_groups - 1 > 256 ? Cfg.num_groups - 1 : 256;
  localparam int unsigned MaxEntries = 1024;

  localparam int unsigned PclkHalf = 1500;
  localparam int unsigned ClkHalf = 3650;
  localparam int unsigned AccessTimeout = 20000;
  localparam int unsigned WatchdogCycles = 1200000;

  // Counters (Table 10a and Section 12.3)
  localparam int unsigned SpecCounters = 16;
  localparam int unsigned MarkedCounter = 15;
  localparam int unsigned CounterAccessCycles = 400;
  // Longer than any sweep of the counter RAM, so every increment has reached it
  localparam int unsigned SettleCycles = 600;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegConfig = 16'h0004;
  localparam logic [15:0] RegBuild = 16'h0008;
  localparam logic [15:0] RegOwn = 16'h0010;
  localparam logic [15:0] RegStatus = 16'h0014;
  localparam logic [15:0] RegSwap = 16'h0018;
  localparam logic [15:0] RegTblIndex = 16'h0020;
  localparam logic [15:0] RegTblData = 16'h0024;
  localparam logic [15:0] RegIrqStatus = 16'h0A00;
  localparam logic [15:0] RegIrqEnable = 16'h0A04;
  localparam logic [15:0] RegWdCfg = 16'h0A08;
  localparam logic [15:0] RegEccCapture = 16'h0A10;
  localparam logic [15:0] RegDbeCapture = 16'h0A14;
  localparam logic [15:0] RegRouteCapt = 16'h0A18;
  localparam logic [15:0] RegRouteDest = 16'h0A1C;
  localparam logic [15:0] RegWdCapture = 16'h0A20;

  localparam logic [15:0] UnlistedAddrs[27] = '{
      16'h000C,
      16'h001C,
      16'h0028,
      16'h002C,
      16'h0038,
      16'h0040,
      16'h00FC,
      16'h0044,
      16'h0400,
      16'h07FC,
      16'h0814,
      16'h09FC,
      16'h0A0C,
      16'h0A24,
      16'h0A28,
      16'h0BF8,
      16'h0BFC,
      16'h0C18,
      16'h0C1C,
      16'h0C20,
      16'h0D00,
      16'h0E00,
      16'h0FFC,
      16'h3000,
      16'h3004,
      16'h8000,
      16'hFFFC
  };

  localparam logic [31:0] MaskIrq = 32'h0000_001F;
  localparam logic [31:0] MaskWdCfg = 32'h0000_1FFF;
  localparam logic [31:0] ResetWdCfg = 32'h0000_0CFF;

  localparam logic [31:0] MaskOwn = 32'h001F_03FF;
  localparam logic [31:0] MaskTblIndex = 32'h3F01_33FF;
  localparam logic [31:0] MaskPortCfg = 32'h01FF_0003;
  localparam logic [31:0] MaskPortFar = 32'h0000_03FF;

  // Marking sets (Table 10), one per role from endpoint to global
  localparam int unsigned MarkSets = 3;
  localparam logic [15:0] RegMarkK = 16'h0C00;
  localparam logic [15:0] RegMarkSlope = 16'h0C04;
  localparam logic [15:0] RegMarkReserved = 16'h0C18;
  localparam logic [15:0] RegMarkLast = 16'h0FFF;
  localparam logic [31:0] MaskMarkK = 32'h8000_FFFF;
  localparam logic [31:0] MaskMarkSlope = 32'h0000_FFFF;

  typedef enum int {
    MarkFldKmin,
    MarkFldKmax,
    MarkFldEnable,
    MarkFldSlope,
    NumMarkFields
  } mark_fld_e;

  localparam int SpecMarkFieldLsb[NumMarkFields] = '{0, 8, 31, 0};
  localparam int SpecMarkFieldWidth[NumMarkFields] = '{8, 8, 1, 16};

  // Adaptive and power settings, in Table 10 order
  typedef enum int {
    SetAdapt,
    SetAdaptLimit,
    SetPwrIdle,
    SetPwrWindow,
    SetPwrShed,
    SetPwrAwake,
    SetPwrClock,
    NumSettings
  } setting_reg_e;

  typedef enum int {
    FldHintWeight,
    FldDivert,
    FldReturn,
    FldWakeCost,
    FldCommitLimit,
    FldIdleTime,
    FldWindow,
    FldShedBelow,
    FldRestoreAbove,
    FldAwakeGlobalMin,
    FldBankMargin,
    FldClockForce,
    NumSettingFields
  } setting_fld_e;

  localparam int HeaderErrBase = 7;
  localparam int HeaderErrLast = 8;
  localparam int HeaderCounterBase = 9;

  // Commit limit reset of P x R / 4, and the committed-count registers
  localparam logic [31:0] ResetAdaptLimit = 32'(int'(Cfg.num_ports) * int'(Cfg.row_buf_depth) / 4);
  localparam logic [15:0] RegCommit = 16'h0300;
  localparam int unsigned CommitPorts = 64;
  localparam logic [31:0] CommitLimitValues[6] = '{
      32'h0000_0000,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h1234_0056,
      32'h0000_8001,
      32'h0000_0040
  };

  // Error block registers and their fields, in Table 10 order
  typedef enum int {
    ErrIrqStatus,
    ErrIrqEnable,
    ErrWdCfg,
    ErrEccCapture,
    ErrDbeCapture,
    ErrRouteCapt,
    ErrRouteDest,
    ErrWdCapture,
    NumErrRegs
  } err_reg_e;

  localparam logic [15:0] SpecErrAddrs[NumErrRegs] = '{
      16'h0A00,
      16'h0A04,
      16'h0A08,
      16'h0A10,
      16'h0A14,
      16'h0A18,
      16'h0A1C,
      16'h0A20
  };

  localparam logic [31:0] SpecErrResets[NumErrRegs] = '{0, 0, 32'h0CFF, 0, 0, 0, 0, 0};

  // Lowest bit and width of each field, in the order of the header identifiers
  localparam int NumErrFields = 22;
  localparam int SpecErrFieldLsb[NumErrFields] = '{
      0,
      1,
      2,
      3,
      4,
      0,
      8,
      0,
      8,
      16,
      24,
      0,
      1,
      8,
      0,
      4,
      9,
      0,
      8,
      16,
      1,
      24
  };
  localparam int SpecErrFieldWidth[NumErrFields] = '{
      1,
      1,
      1,
      1,
      1,
      8,
      5,
      1,
      6,
      2,
      7,
      1,
      1,
      6,
      4,
      5,
      10,
      1,
      6,
      3,
      1,
      3
  };

  localparam logic [15:0] SpecSettingAddrs[NumSettings] = '{
      16'h0030,
      16'h0034,
      16'h0800,
      16'h0804,
      16'h0808,
      16'h080C,
      16'h0810
  };

  localparam string SettingNames[NumSettings] = '{
      "ADAPT",
      "ADAPT_LIMIT",
      "PWR_IDLE",
      "PWR_WINDOW",
      "PWR_SHED",
      "PWR_AWAKE",
      "PWR_CLOCK"
  };

  import "DPI-C" function int regs_header_offset(input int id);
  import "DPI-C" function int regs_header_reset(input int id);
  import "DPI-C" function int regs_header_shift(input int id);
  import "DPI-C" function int regs_header_mask(input int id);
  import "DPI-C" function int regs_err_offset(input int id);
  import "DPI-C" function int regs_err_reset(input int id);
  import "DPI-C" function int regs_err_shift(input int id);
  import "DPI-C" function int regs_err_mask(input int id);
  import "DPI-C" function int regs_counter_offset(
    input int port,
    input int counter,
    input int high
  );
  import "DPI-C" function int regs_counter_total();
  import "DPI-C" function int regs_adapt_limit_reset(
    input int ports,
    input int row_depth
  );
  import "DPI-C" function int regs_commit_offset(input int port);
  import "DPI-C" function int regs_commit_shift(input int id);
  import "DPI-C" function int regs_commit_mask(input int id);
  import "DPI-C" function int regs_mark_offset(
    input int set,
    input int slope
  );
  import "DPI-C" function int regs_mark_reset(input int slope);
  import "DPI-C" function int regs_mark_shift(input int id);
  import "DPI-C" function int regs_mark_mask(input int id);
  import "DPI-C" function int regs_mark_range(input int id);
  import "DPI-C" function int regs_counter_marked();

  function automatic setting_reg_e field_register(setting_fld_e field);
    case (field)
      FldHintWeight, FldDivert, FldReturn, FldWakeCost: return SetAdapt;
      FldCommitLimit:                                   return SetAdaptLimit;
      FldIdleTime:                                      return SetPwrIdle;
      FldWindow:                                        return SetPwrWindow;
      FldShedBelow, FldRestoreAbove:                    return SetPwrShed;
      FldClockForce:                                    return SetPwrClock;
      default:                                          return SetPwrAwake;
    endcase
  endfunction

  function automatic logic [15:0] setting_addr(setting_reg_e id);
    return 16'(regs_header_offset(int'(id)));
  endfunction

  function automatic logic [31:0] field_mask(setting_fld_e field);
    return 32'(regs_header_mask(int'(field)));
  endfunction

  // Writable bits of a register, the union of its field masks
  function automatic logic [31:0] setting_mask(setting_reg_e id);
    logic [31:0] mask;
    mask = '0;
    for (int f = 0; f < int'(NumSettingFields); f++) begin
      if (field_register(setting_fld_e'(f)) == id) mask |= field_mask(setting_fld_e'(f));
    end
    return mask;
  endfunction

  function automatic logic [31:0] field_of(setting_fld_e field, logic [31:0] value);
    return (value & field_mask(field)) >> regs_header_shift(int'(field));
  endfunction

  function automatic logic [31:0] field_to(setting_fld_e field, logic [31:0] value);
    return (value << regs_header_shift(int'(field))) & field_mask(field);
  endfunction

  function automatic logic [15:0] reg_port_cfg(int p);
    return 16'(16'h0100 + 8 * p);
  endfunction

  function automatic logic [15:0] reg_port_far(int p);
    return 16'(16'h0104 + 8 * p);
  endfunction

  function automatic logic [15:0] reg_mark_k(int r);
    return RegMarkK + 16'(8 * r);
  endfunction

  function automatic logic [15:0] reg_mark_slope(int r);
    return RegMarkSlope + 16'(8 * r);
  endfunction

  function automatic logic [15:0] reg_counter(int p, int k, bit high = 1'b0);
    return 16'(32'h1000 + 32'h80 * p + 8 * k + (high ? 4 : 0));
  endfunction

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------
  logic pclk = 1'b0;
  logic clk = 1'b0;
  logic presetn_raw = 1'b1;
  logic rst_n_raw = 1'b1;
  logic presetn;
  logic rst_n;

  // The periods default to the parameters above. +clk_ps and +pclk_ps set
  // them per run, and +pclk_phase_ps delays the first pclk edge, so that
  // the edges of the two clocks never meet. An odd pclk period gives a high
  // phase 1 ps longer than the low phase.
  time  pclk_half = time'(PclkHalf);
  time  pclk_full = time'(2 * PclkHalf);
  time  clk_half = time'(ClkHalf);
  time  pclk_phase = 0;
  bit   clocks_set = 1'b0;

  initial begin
    int unsigned value;
    if ($value$plusargs("pclk_ps=%d", value)) begin
      pclk_half = time'(value) / 2;
      pclk_full = time'(value);
    end
    if ($value$plusargs("clk_ps=%d", value)) clk_half = time'(value) / 2;
    if ($value$plusargs("pclk_phase_ps=%d", value)) pclk_phase = time'(value);
    clocks_set = 1'b1;
  end

  // The clock delays are never zero, but Verilator cannot see that
  /* verilator lint_off ZERODLY */

  initial begin
    wait (clocks_set);
    if (pclk_phase != 0) #(pclk_phase);
    forever begin
      #(pclk_full - pclk_half) pclk = 1'b1;
      #(pclk_half) pclk = 1'b0;
    end
  end

  initial begin
    wait (clocks_set);
    forever #(clk_half) clk = !clk;
  end
  /* verilator lint_on ZERODLY */

  elh_rst_sync u_rst_sync_apb (
      .clk   (pclk),
      .rst_n (presetn_raw),
      .rst_no(presetn)
  );

  elh_rst_sync u_rst_sync_core (
      .clk   (clk),
      .rst_n (rst_n_raw),
      .rst_no(rst_n)
  );

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  apb_req_t                    apb_req;
  apb_rsp_t                    apb_rsp;
  own_cfg_t                    own;
  port_cfg_t                   port_cfg     [       P];
  adapt_cfg_t                  adapt_cfg;
  pwr_cfg_t                    pwr_cfg;
  logic                        clk_force;
  tbl_wr_t                     tbl_wr;
  logic                        tbl_swap;
  tbl_rd_req_t                 tbl_rd_req   [       P];
  tbl_rd_rsp_t                 tbl_rd_rsp   [       P];
  logic                        copy_busy    [       P];
  logic                        sweep_busy   [       P];
  cnt_inc_t                    cnt_inc      [       P];
  err_cfg_t                    err_cfg;
  logic        [NumCauses-1:0] err_clear;
  err_status_t                 err_status;
  logic        [         15:0] commit_limit;
  logic        [         15:0] commit_count [       P];
  logic        [         15:0] commit_peak  [       P];
  logic        [        P-1:0] commit_read;
  mark_cfg_t                   mark_cfg     [MarkSets];

  elh_csr #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_dut (
      .pclk          (pclk),
      .presetn       (presetn),
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .own_o         (own),
      .port_cfg_o    (port_cfg),
      .adapt_cfg_o   (adapt_cfg),
      .pwr_cfg_o     (pwr_cfg),
      .clk_force_o   (clk_force),
      .tbl_wr_o      (tbl_wr),
      .tbl_swap_o    (tbl_swap),
      .tbl_rd_req_o  (tbl_rd_req),
      .tbl_rd_rsp_i  (tbl_rd_rsp),
      .copy_busy_i   (copy_busy),
      .sweep_busy_i  (sweep_busy),
      .cnt_inc_i     (cnt_inc),
      .err_cfg_o     (err_cfg),
      .err_clear_o   (err_clear),
      .err_status_i  (err_status),
      .commit_limit_o(commit_limit),
      .commit_count_i(commit_count),
      .commit_peak_i (commit_peak),
      .commit_read_o (commit_read),
      .mark_cfg_o    (mark_cfg)
  );

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  string test_name = "none";
  int unsigned seed = 1;
  bit verdict_done = 1'b0;

  task automatic fail(string reason);
    if (!verdict_done) begin
      verdict_done = 1'b1;
      $display("FAIL %s: %s", test_name, reason);
      $fatal(1, "%s", reason);
    end
  endtask

  int unsigned clk_cycles = 0;
  always @(posedge clk) begin
    clk_cycles <= clk_cycles + 1;
    if (clk_cycles > WatchdogCycles) begin
      fail($sformatf("watchdog after %0d clk cycles", clk_cycles));
    end
  end

  // --------------------------------------------------------------------------
  // Port stand-in
  // --------------------------------------------------------------------------
  // Each port keeps two copies of each table and its own active selection,
  // and runs the sweep after reset. The copy after a swap is done at once and
  // only its busy time is drawn, so shadow reads during a copy are defined.
  // Read responses set the reserved entry bit, which must never reach PRDATA.
  logic        [7:0] port_table                 [P] [2][3][MaxEntries];
  bit                port_active                [P];
  int                copy_left                  [P];
  int                sweep_left                 [P];
  int                copy_min = 20;
  int                copy_max = 60;
  int                read_delay_min = 1;
  int                read_delay_max = 12;
  int                read_left = -1;
  int                read_port = 0;
  tbl_rd_req_t       read_cmd;
  int unsigned       wr_pulses = 0;
  int unsigned       swap_pulses = 0;
  int unsigned       rd_pulses = 0;
  time               copy_end_time = 0;
  bit                model_copy_busy = 1'b0;
  // Sweep cycles after each core reset, shortened by the tests of a build
  // with few groups
  int unsigned       sweep_length = SweepCycles;
  time               sweep_end_time = 0;

  function automatic int draw(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < P; p++) begin
        copy_busy[p]  <= 1'b0;
        sweep_busy[p] <= 1'b1;
        tbl_rd_rsp[p] <= '0;
        copy_left[p]   = 0;
        sweep_left[p]  = sweep_length;
        port_active[p] = 1'b0;
      end
      for (int p = 0; p < P; p++) begin
        for (int c = 0; c < 2; c++) begin
          for (int t = 0; t < 3; t++) begin
            for (int i = 0; i < MaxEntries; i++) begin
              port_table[p][c][t][i] = 8'h00;
            end
          end
        end
      end
      read_left = -1;
      model_copy_busy = 1'b0;
    end else begin
      bit any_busy;
      bit any_sweep;
      int requests;

      any_busy  = 1'b0;
      any_sweep = 1'b0;
      for (int p = 0; p < P; p++) begin
        any_busy |= copy_busy[p];
        any_sweep |= sweep_busy[p];
      end

      // commands from the register file
      if (tbl_wr.valid) begin
        wr_pulses++;
        if (any_busy) fail("table write while a port is copy-busy");
        if (any_sweep) fail("table write during the sweep");
        if (tbl_swap) fail("table write and swap in one cycle");
        for (int p = 0; p < P; p++) begin
          port_table[p][!port_active[p]][tbl_wr.tbl][tbl_wr.index] = tbl_wr.entry;
        end
      end

      if (tbl_swap) begin
        swap_pulses++;
        if (any_busy) fail("swap while a port is copy-busy");
        for (int p = 0; p < P; p++) begin
          port_active[p] = !port_active[p];
          copy_left[p]   = draw(copy_min, copy_max);
          for (int t = 0; t < 3; t++) begin
            for (int i = 0; i < MaxEntries; i++) begin
              port_table[p][!port_active[p]][t][i] = port_table[p][port_active[p]][t][i];
            end
          end
        end
      end

      requests = 0;
      for (int p = 0; p < P; p++) begin
        if (tbl_rd_req[p].valid) begin
          requests++;
          read_port = p;
          read_cmd  = tbl_rd_req[p];
        end
      end
      if (requests > 1) fail("table read sent to more than one port");
      if (requests == 1) begin
        rd_pulses++;
        if (read_left >= 0) fail("table read while another is outstanding");
        read_left = draw(read_delay_min, read_delay_max);
      end

      // responses and busy levels
      for (int p = 0; p < P; p++) begin
        tbl_rd_rsp[p] <= '0;
      end
      if (read_left == 0) begin
        tbl_rd_rsp_t rsp;
        bit          copy;
        copy = read_cmd.active ? port_active[read_port] : !port_active[read_port];
        rsp.valid = 1'b1;
        rsp.entry = port_table[read_port][copy][read_cmd.tbl][read_cmd.index] | 8'h40;
        tbl_rd_rsp[read_port] <= rsp;
      end
      if (read_left >= 0) read_left--;

      model_copy_busy = 1'b0;
      for (int p = 0; p < P; p++) begin
        if (copy_left[p] > 0) copy_left[p]--;
        copy_busy[p] <= copy_left[p] > 0;
        model_copy_busy |= copy_left[p] > 0;
        if (sweep_left[p] > 0) sweep_left[p]--;
        sweep_busy[p] <= sweep_left[p] > 0;
      end
      if (any_busy && !model_copy_busy) copy_end_time = $time;
    end
  end

  always @(negedge sweep_busy[0]) sweep_end_time = $time;

  // --------------------------------------------------------------------------
  // Error block stand-in
  // --------------------------------------------------------------------------
  // Tests drive the cause bits and captures. A clear pulse drops its cause
  // bits and the valid bit of their captures, as the error block does.
  logic [NumCauses-1:0] clear_log       [$];
  logic [NumCauses-1:0] ref_clear_log   [$];
  logic [NumCauses-1:0] last_clear = '0;

  initial err_status = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status = '0;
      last_clear = '0;
    end else begin
      if (err_clear != '0) begin
        if (last_clear != '0) fail("IRQ_STATUS clear pulse longer than one cycle");
        clear_log.push_back(err_clear);
        err_status.cause &= ~err_clear;
        if (err_clear[CauseEccCorrected]) err_status.corrected.valid = 1'b0;
        if (err_clear[CauseEccUncorrected]) err_status.uncorrected.valid = 1'b0;
        if (err_clear[CauseRouteDrop]) err_status.route.valid = 1'b0;
        if (err_clear[CauseWatchdog]) err_status.watchdog.valid = 1'b0;
      end
      last_clear = err_clear;
    end
  end

  // --------------------------------------------------------------------------
  // Counter events
  // --------------------------------------------------------------------------
  // Increments are drawn after each rising edge and counted at the edge that
  // samples them. Mode 0 drives none, 1 a random pattern with a density per
  // port, 2 every counter of every port, and 3 only the selected counter.
  typedef enum int {
    IncOff,
    IncRandom,
    IncAll,
    IncOne
  } inc_mode_e;

  inc_mode_e          inc_mode = IncOff;
  int                 inc_port = 0;
  int                 inc_counter = 0;
  logic        [63:0] model_count       [P][SpecCounters];
  int unsigned        inc_total = 0;

  initial begin
    for (int p = 0; p < P; p++) cnt_inc[p] = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < P; p++) begin
        for (int k = 0; k < int'(SpecCounters); k++) model_count[p][k] = '0;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        for (int k = 0; k < int'(SpecCounters); k++) begin
          if (cnt_inc[p][k]) begin
            model_count[p][k]++;
            inc_total++;
          end
        end
      end
    end
    for (int p = 0; p < P; p++) begin
      cnt_inc_t value;
      unique case (inc_mode)
        IncRandom: begin
          for (int k = 0; k < int'(SpecCounters); k++) begin
            value[k] = ($urandom % 16) < 32'((p + k) % 16);
          end
        end
        IncAll:  value = '1;
        IncOne:  value = p == inc_port ? cnt_inc_t'(1) << inc_counter : '0;
        default: value = '0;
      endcase
      cnt_inc[p] <= value;
    end
  end

  // --------------------------------------------------------------------------
  // Committed-count stand-in
  // --------------------------------------------------------------------------
  // Count and peak of every port change in every core cycle, unless held,
  // so that a read shows which cycle it sampled. Every cycle with a
  // commit_read bit set is logged with the values of that cycle. The values
  // come from a generator of their own, which leaves the draws of the other
  // tests unchanged.
  typedef struct {
    int          port;
    logic [31:0] value;
  } commit_pulse_t;

  commit_pulse_t commit_pulses                [$];
  int unsigned   commit_state = 32'h2545_F491;
  bit            commit_hold = 1'b0;
  int unsigned   commit_reads = 0;

  function automatic logic [15:0] commit_next();
    commit_state ^= commit_state << 13;
    commit_state ^= commit_state >> 17;
    commit_state ^= commit_state << 5;
    return commit_state[15:0];
  endfunction

  initial begin
    for (int p = 0; p < P; p++) begin
      commit_count[p] = '0;
      commit_peak[p]  = '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && $isunknown(commit_read)) fail("commit_read_o unknown");
    for (int p = 0; p < P; p++) begin
      if (commit_read[p] === 1'b1) begin
        commit_pulses.push_back('{port: p, value: {commit_peak[p], commit_count[p]}});
      end
    end
    if (!commit_hold) begin
      for (int p = 0; p < P; p++) begin
        commit_count[p] <= commit_next();
        commit_peak[p]  <= commit_next();
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference register model
  // --------------------------------------------------------------------------
  logic        [31:0] ref_own;
  logic        [31:0] ref_tbl_index;
  logic        [31:0] ref_port_cfg    [          P];
  logic        [31:0] ref_port_far    [          P];
  logic        [31:0] ref_setting     [NumSettings];
  logic        [31:0] ref_irq_enable;
  logic        [31:0] ref_wd_cfg;
  logic        [31:0] ref_mark_k      [   MarkSets];
  logic        [31:0] ref_mark_slope  [   MarkSets];
  logic        [63:0] ref_snapshot;
  bit                 ref_active;
  int                 ref_commit_port;
  logic        [ 7:0] ref_table       [          2] [3][MaxEntries];
  int unsigned        ref_wr_pulses;
  int unsigned        ref_swap_pulses;

  function automatic void ref_reset();
    ref_own = '0;
    ref_tbl_index = '0;
    for (int p = 0; p < P; p++) begin
      ref_port_cfg[p] = '0;
      ref_port_far[p] = '0;
    end
    for (int r = 0; r < int'(NumSettings); r++) begin
      ref_setting[r] = 32'(regs_header_reset(r));
    end
    // The commit limit resets to a value of the configuration, which the
    // header does not carry
    ref_setting[SetAdaptLimit] = ResetAdaptLimit;
    ref_irq_enable = '0;
    ref_wd_cfg = ResetWdCfg;
    for (int r = 0; r < int'(MarkSets); r++) begin
      ref_mark_k[r]     = '0;
      ref_mark_slope[r] = '0;
    end
    ref_snapshot = '0;
    ref_clear_log.delete();
    clear_log.delete();
    ref_active = 1'b0;
    for (int c = 0; c < 2; c++) begin
      for (int t = 0; t < 3; t++) begin
        for (int i = 0; i < MaxEntries; i++) begin
          ref_table[c][t][i] = 8'h00;
        end
      end
    end
  endfunction

  function automatic int unsigned table_size(int t);
    case (t)
      0: return GroupEntries;
      1: return RouterEntries;
      2: return EndpointEntries;
      default: return 0;
    endcase
  endfunction

  // Reference outcome of one access: error flag, read data, and side effects
  // applied to the model when apply is set.
  function automatic bit ref_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                                    logic [3:0] strb, output logic [31:0] rdata, input bit apply);
    int t;
    int index;
    int port;
    rdata = '0;
    ref_commit_port = -1;
    if (addr[1:0] != 2'b00) return 1'b1;
    if (write && strb != 4'hF) return 1'b1;
    if (addr >= RegCommit && addr < RegCommit + 16'(4 * CommitPorts)) begin
      port = (int'(addr) - int'(RegCommit)) / 4;
      if (write || port >= P) return 1'b1;
      // The data are those of the sample cycle, checked against its pulse
      ref_commit_port = port;
      return 1'b0;
    end
    if (addr >= 16'h0100 && addr < 16'h0300) begin
      port = (int'(addr) - 'h100) / 8;
      if (port >= P) return 1'b1;
      if (addr[2]) begin
        rdata = ref_port_far[port];
        if (write && apply) ref_port_far[port] = wdata & MaskPortFar;
      end else begin
        rdata = ref_port_cfg[port];
        if (write && apply) ref_port_cfg[port] = wdata & MaskPortCfg;
      end
      return 1'b0;
    end
    if (addr >= RegMarkK && addr < RegMarkReserved) begin
      int set;
      set = (int'(addr) - int'(RegMarkK)) / 8;
      if (addr[2]) begin
        rdata = ref_mark_slope[set];
        if (write && apply) ref_mark_slope[set] = wdata & MaskMarkSlope;
      end else begin
        rdata = ref_mark_k[set];
        if (write && apply) ref_mark_k[set] = wdata & MaskMarkK;
      end
      return 1'b0;
    end
    if (addr >= 16'h1000 && addr < 16'h3000) begin
      int counter;
      port    = (int'(addr) - 'h1000) / 'h80;
      counter = int'(addr[6:3]);
      if (!Cfg.en_counters || write || port >= P || counter >= int'(SpecCounters)) return 1'b1;
      if (addr[2]) begin
        rdata = ref_snapshot[63:32];
      end else begin
        rdata = model_count[port][counter][31:0];
        if (apply) ref_snapshot = model_count[port][counter];
      end
      return 1'b0;
    end
    for (int r = 0; r < int'(NumSettings); r++) begin
      if (addr == setting_addr(setting_reg_e'(r))) begin
        rdata = ref_setting[r];
        if (write && apply) ref_setting[r] = wdata & setting_mask(setting_reg_e'(r));
        return 1'b0;
      end
    end
    t     = int'(ref_tbl_index[13:12]);
    index = int'(ref_tbl_index[9:0]);
    port  = int'(ref_tbl_index[29:24]);
    case (addr)
      RegId: begin
        rdata = 32'h454C_4801;
        return write;
      end
      RegConfig: begin
        rdata = {16'(Cfg.num_groups), 4'h0, 4'(Cfg.tiles_per_side), 1'b0, 7'(Cfg.num_ports)};
        return write;
      end
      RegBuild: begin
        rdata = {29'h0, Cfg.en_counters, Cfg.en_sleep, Cfg.en_nonminimal};
        return write;
      end
      RegOwn: begin
        rdata = ref_own;
        if (write && apply) ref_own = wdata & MaskOwn;
        return 1'b0;
      end
      RegStatus: begin
        rdata = {29'h0, ref_active, 2'b00};
        return write;
      end
      RegSwap: begin
        if (write && wdata[0] && apply) begin
          ref_active = !ref_active;
          ref_swap_pulses++;
          for (int tt = 0; tt < 3; tt++) begin
            for (int i = 0; i < MaxEntries; i++) begin
              ref_table[!ref_active][tt][i] = ref_table[ref_active][tt][i];
            end
          end
        end
        return 1'b0;
      end
      RegIrqStatus: begin
        rdata = 32'(err_status.cause);
        if (write && apply && wdata[4:0] != '0) ref_clear_log.push_back(wdata[4:0]);
        return 1'b0;
      end
      RegIrqEnable: begin
        rdata = ref_irq_enable;
        if (write && apply) ref_irq_enable = wdata & MaskIrq;
        return 1'b0;
      end
      RegWdCfg: begin
        rdata = ref_wd_cfg;
        if (write && apply) ref_wd_cfg = wdata & MaskWdCfg;
        return 1'b0;
      end
      RegEccCapture, RegDbeCapture: begin
        ecc_capture_t capture;
        capture = addr == RegEccCapture ? err_status.corrected : err_status.uncorrected;
        rdata = {1'b0, capture.addr, 6'h0, capture.bank, 2'b00, capture.port, 7'h0, capture.valid};
        return write;
      end
      RegRouteCapt: begin
        rdata = {
          18'h0, err_status.route.port, 6'h0, err_status.route.level, err_status.route.valid
        };
        return write;
      end
      RegRouteDest: begin
        rdata = {13'h0, err_status.route.group, err_status.route.router, err_status.route.endpoint};
        return write;
      end
      RegWdCapture: begin
        rdata = {
          5'h0,
          err_status.watchdog.column,
          5'h0,
          err_status.watchdog.vc,
          2'b00,
          err_status.watchdog.port,
          6'h0,
          err_status.watchdog.input_queue,
          err_status.watchdog.valid
        };
        return write;
      end
      RegTblIndex: begin
        rdata = ref_tbl_index;
        if (write && apply) ref_tbl_index = wdata & MaskTblIndex;
        return 1'b0;
      end
      RegTblData: begin
        if (t == 3 || index >= table_size(t)) return 1'b1;
        if (write) begin
          if (apply) begin
            ref_table[!ref_active][t][index] = {wdata[7], 1'b0, wdata[5:0]};
            ref_wr_pulses++;
          end
          return 1'b0;
        end
        if (port >= P) return 1'b1;
        rdata = 32'(ref_table[ref_tbl_index[16]?ref_active : !ref_active][t][index] & 8'hBF);
        return 1'b0;
      end
      default: return 1'b1;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // APB master
  // --------------------------------------------------------------------------
  bit          apb_abort = 1'b0;
  time         last_done_time = 0;
  time         rst_fall_time = 0;
  time         rst_rise_time = 0;
  int unsigned rst_fall_cycle = 0;

  initial begin
    apb_req = '0;
  end

  always @(negedge rst_n) begin
    rst_fall_time  = $time;
    rst_fall_cycle = clk_cycles;
  end

  always @(posedge rst_n) rst_rise_time = $time;

  // Drives one transfer. Returns 0 when the transfer was cut off by apb_abort.
  task automatic apb_raw(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waited;
    rdata = '0;
    err   = 1'b0;
    @(posedge pclk);
    if (apb_abort) return;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= write;
    apb_req.paddr   <= addr;
    apb_req.pwdata  <= write ? wdata : 32'h0;
    apb_req.pstrb   <= write ? strb : 4'h0;
    apb_req.pprot   <= 3'(seed);
    @(posedge pclk);
    if (apb_abort) return;
    apb_req.penable <= 1'b1;
    waited = 0;
    forever begin
      @(negedge pclk);
      if (apb_abort) return;
      if (apb_rsp.pready) break;
      if (apb_rsp.pslverr) fail($sformatf("PSLVERR without PREADY in an access to 0x%04h", addr));
      waited++;
      if (waited > AccessTimeout) fail($sformatf("access to 0x%04h never completed", addr));
    end
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(posedge pclk);
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    last_done_time = $time;
  endtask

  // Transfer checked against the reference model
  task automatic apb_check(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic [31:0] exp_rdata;
    bit          err;
    bit          exp_err;
    int          pulses_before;
    pulses_before = commit_pulses.size();
    apb_raw(write, addr, wdata, strb, rdata, err);
    exp_err = ref_access(write, addr, wdata, strb, exp_rdata, 1'b1);
    if (err != exp_err) begin
      fail($sformatf(
           "%s 0x%04h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, err, exp_err));
    end
    check_commit_read(addr, pulses_before, err ? -1 : ref_commit_port, rdata);
    if (ref_commit_port >= 0) return;
    // copy-busy in STATUS is checked by the tests that time it
    if (!write && addr == RegStatus) begin
      rdata[1] = 1'b0;
    end
    if (!write && !err && rdata != exp_rdata) begin
      fail($sformatf("read 0x%04h: 0x%08h, expected 0x%08h", addr, rdata, exp_rdata));
    end
  endtask

  task automatic apb_expect_error(input bit write, input logic [15:0] addr,
                                  input logic [31:0] wdata, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          err;
    int          pulses_before;
    pulses_before = commit_pulses.size();
    apb_raw(write, addr, wdata, strb, rdata, err);
    if (!err) begin
      fail($sformatf("%s 0x%04h: expected PSLVERR", write ? "write" : "read", addr));
    end
    check_commit_read(addr, pulses_before, -1, rdata);
  endtask

  // A COMMIT read pulses commit_read for its own port in exactly one cycle
  // and returns the count and peak of that cycle. Every other access, and a
  // COMMIT access with PSLVERR, pulses nothing.
  task automatic check_commit_read(logic [15:0] addr, int pulses_before, int port,
                                   logic [31:0] rdata);
    int pulses;
    pulses = commit_pulses.size() - pulses_before;
    if (port < 0) begin
      if (pulses != 0) begin
        fail($sformatf(
             "access to 0x%04h pulsed commit_read for port %0d",
             addr,
             commit_pulses[pulses_before].port
             ));
      end
      return;
    end
    commit_reads++;
    if (pulses != 1 || commit_pulses[pulses_before].port != port) begin
      fail($sformatf(
           "read of COMMIT[%0d]: %0d commit_read pulses%s",
           port,
           pulses,
           pulses > 0 ? $sformatf(
               ", the first for port %0d", commit_pulses[pulses_before].port
           ) : ""
           ));
    end
    if (rdata !== commit_pulses[pulses_before].value) begin
      fail($sformatf(
           "read of COMMIT[%0d]: 0x%08h, the sample cycle held 0x%08h",
           port,
           rdata,
           commit_pulses[pulses_before].value
           ));
    end
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] wdata);
    apb_check(1'b1, addr, wdata);
  endtask

  task automatic rd(logic [15:0] addr);
    apb_check(1'b0, addr, 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // APB output timing
  // --------------------------------------------------------------------------
  // PREADY, PSLVERR and PRDATA may change only at a rising pclk edge, with a
  // change of PSEL, PENABLE, PADDR, PWRITE, PWDATA or PSTRB, or while presetn
  // is low. A change is judged 1 ps after it, because the edge or input that
  // caused it may be logged later in the same time step.
  typedef enum int {
    ApbReady,
    ApbError,
    ApbData,
    NumApbOutputs
  } apb_output_e;

  localparam string ApbOutputNames[NumApbOutputs] = '{"PREADY", "PSLVERR", "PRDATA"};

  typedef struct {
    apb_output_e output_id;
    time         at;
    bit          preset_low;
  } apb_change_t;

  apb_change_t apb_changes          [            $];
  event        apb_changed;
  bit          apb_watch_on = 1'b0;
  time         pclk_rise_times      [            $];
  time         preset_fall_time = 0;
  time         preset_rise_time = 0;
  int unsigned apb_change_count     [NumApbOutputs];

  // The last few distinct times of an event
  function automatic void note_time(ref time times[$]);
    if (times.size() == 0 || times[times.size()-1] != $time) times.push_back($time);
    if (times.size() > 4) void'(times.pop_front());
  endfunction

  function automatic bit time_listed(const ref time times[$], input time t);
    foreach (times[i]) if (times[i] == t) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void note_apb_change(apb_output_e output_id);
    if (apb_watch_on) apb_changes.push_back('{output_id, $time, presetn !== 1'b1});
  endfunction

  always @(posedge pclk) note_time(pclk_rise_times);
  always @(negedge presetn) preset_fall_time = $time;
  always @(posedge presetn) preset_rise_time = $time;

  // Outputs before the first APB reset are not judged
  initial begin
    for (int i = 0; i < int'(NumApbOutputs); i++) apb_change_count[i] = 0;
    wait (presetn === 1'b0);
    apb_watch_on = 1'b1;
  end

  always @(apb_rsp.pready) begin
    note_apb_change(ApbReady);
    ->apb_changed;
  end
  always @(apb_rsp.pslverr) begin
    note_apb_change(ApbError);
    ->apb_changed;
  end
  always @(apb_rsp.prdata) begin
    note_apb_change(ApbData);
    ->apb_changed;
  end

  task automatic judge_apb_change(apb_change_t change);
    time last_rise;
    apb_change_count[change.output_id]++;
    if (change.preset_low || change.at == preset_fall_time) return;
    if (time_listed(pclk_rise_times, change.at)) return;
    last_rise = 0;
    foreach (pclk_rise_times[i]) if (pclk_rise_times[i] < change.at) last_rise = pclk_rise_times[i];
    fail($sformatf(
         "%s changed at %0d ps between pclk edges, %0d ps after the rising edge at %0d ps (rst_n last fell at %0d ps and rose at %0d ps, presetn last fell at %0d ps and rose at %0d ps)",
         ApbOutputNames[change.output_id],
         change.at,
         change.at - last_rise,
         last_rise,
         rst_fall_time,
         rst_rise_time,
         preset_fall_time,
         preset_rise_time
         ));
  endtask

  initial begin
    forever begin
      if (apb_changes.size() == 0) @(apb_changed);
      #1;
      while (apb_changes.size() != 0 && apb_changes[0].at < $time) begin
        judge_apb_change(apb_changes.pop_front());
      end
    end
  end

  // The check must have seen every output move
  task automatic check_apb_watch();
    $display("NOTE APB outputs judged: %0d PREADY, %0d PSLVERR and %0d PRDATA changes",
             apb_change_count[ApbReady], apb_change_count[ApbError], apb_change_count[ApbData]);
    if (apb_change_count[ApbReady] < 2 || apb_change_count[ApbData] == 0) begin
      fail("APB output check saw PREADY or PRDATA stand still");
    end
  endtask

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [31:0] tbl_index_value(int t, int index, bit active, int port);
    return {2'b00, 6'(port), 7'h0, active, 2'b00, 2'(t), 2'b00, 10'(index)};
  endfunction

  // Outputs of the register file against the model
  task automatic check_outputs();
    @(posedge clk);
    @(posedge clk);
    if (own.own_group != ref_own[9:0] || own.own_router != ref_own[20:16]) begin
      fail("own_o differs from OWN");
    end
    for (int p = 0; p < P; p++) begin
      if (port_cfg[p].role != role_e'(ref_port_cfg[p][1:0])
          || port_cfg[p].allowance != ref_port_cfg[p][24:16]
          || port_cfg[p].far_group != ref_port_far[p][9:0]) begin
        fail($sformatf("port_cfg_o[%0d] differs from PORT_CFG/PORT_FAR", p));
      end
    end
    check_setting_outputs();
    check_err_outputs();
    check_mark_outputs();
    if (commit_pulses.size() != int'(commit_reads)) begin
      fail($sformatf(
           "%0d commit_read pulses for %0d COMMIT reads", commit_pulses.size(), commit_reads));
    end
    if (wr_pulses != ref_wr_pulses) begin
      fail($sformatf("%0d table write pulses, expected %0d", wr_pulses, ref_wr_pulses));
    end
    if (swap_pulses != ref_swap_pulses) begin
      fail($sformatf("%0d swap pulses, expected %0d", swap_pulses, ref_swap_pulses));
    end
  endtask

  function automatic logic [31:0] output_field(setting_fld_e field);
    case (field)
      FldHintWeight:     return 32'(adapt_cfg.hint_weight);
      FldDivert:         return 32'(adapt_cfg.divert_threshold);
      FldReturn:         return 32'(adapt_cfg.return_threshold);
      FldWakeCost:       return 32'(adapt_cfg.wake_cost);
      FldCommitLimit:    return 32'(commit_limit);
      FldIdleTime:       return 32'(pwr_cfg.idle_time);
      FldWindow:         return 32'(pwr_cfg.window);
      FldShedBelow:      return 32'(pwr_cfg.shed_below);
      FldRestoreAbove:   return 32'(pwr_cfg.restore_above);
      FldAwakeGlobalMin: return 32'(pwr_cfg.awake_global_min);
      FldClockForce:     return 32'(clk_force);
      default:           return 32'(pwr_cfg.bank_margin);
    endcase
  endfunction

  // adapt_cfg_o and pwr_cfg_o against the model, field by field
  task automatic check_setting_outputs();
    for (int f = 0; f < int'(NumSettingFields); f++) begin
      setting_fld_e field;
      logic [31:0] expected;
      field    = setting_fld_e'(f);
      expected = field_of(field, ref_setting[field_register(field)]);
      if (output_field(field) !== expected) begin
        fail($sformatf(
             "%s field %s drives 0x%0h, expected 0x%0h",
             SettingNames[field_register(
                 field
             )],
             field.name(),
             output_field(
                 field
             ),
             expected
             ));
      end
    end
  endtask

  // mark_cfg_o against the model, without waiting
  task automatic check_mark_outputs();
    for (int r = 0; r < int'(MarkSets); r++) begin
      if (mark_cfg[r].kmin !== ref_mark_k[r][7:0] || mark_cfg[r].kmax !== ref_mark_k[r][15:8]
          || mark_cfg[r].enable !== ref_mark_k[r][31] || mark_cfg[r].slope !== ref_mark_slope[r][15:0])
      begin
        fail($sformatf(
             "mark_cfg_o[%0d] drives 0x%0h, MARK_K 0x%08h and MARK_SLOPE 0x%08h",
             r,
             mark_cfg[r],
             ref_mark_k[r],
             ref_mark_slope[r]
             ));
      end
    end
  endtask

  // err_cfg_o and the IRQ_STATUS clear pulses against the model
  task automatic check_err_outputs();
    if (32'(err_cfg.irq_enable) != ref_irq_enable) begin
      fail($sformatf("irq_enable drives 0x%0h, expected 0x%0h", err_cfg.irq_enable, ref_irq_enable
           ));
    end
    if (err_cfg.wd_limit != ref_wd_cfg[7:0] || err_cfg.wd_shift != ref_wd_cfg[12:8]) begin
      fail($sformatf(
           "watchdog settings drive %0d and %0d, WD_CFG 0x%08h",
           err_cfg.wd_limit,
           err_cfg.wd_shift,
           ref_wd_cfg
           ));
    end
    if (clear_log.size() != ref_clear_log.size()) begin
      fail($sformatf(
           "%0d IRQ_STATUS clear pulses, expected %0d", clear_log.size(), ref_clear_log.size()));
    end
    foreach (clear_log[i]) begin
      if (clear_log[i] != ref_clear_log[i]) begin
        fail($sformatf("clear pulse %0d is 0x%0h, expected 0x%0h", i, clear_log[i], ref_clear_log[i]
             ));
      end
    end
  endtask

  time core_release_time = 0;

  task automatic core_reset_pulse(int hold_cycles = 3);
    @(negedge clk);
    rst_n_raw = 1'b0;
    ref_reset();
    ref_wr_pulses   = 0;
    ref_swap_pulses = 0;
    repeat (hold_cycles) @(negedge clk);
    core_release_time = $time;
    wr_pulses = 0;
    swap_pulses = 0;
    rst_n_raw = 1'b1;
  endtask

  task automatic wait_ready();
    repeat (SweepCycles + 12) @(posedge clk);
    repeat (24) @(posedge pclk);
  endtask

  task automatic wait_copy_done();
    while (model_copy_busy) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic table_write(int t, int index, logic [7:0] entry);
    wr(RegTblIndex, tbl_index_value(t, index, 1'b0, 0));
    wr(RegTblData, {24'h0, entry});
  endtask

  task automatic table_read(int t, int index, bit active, int port);
    wr(RegTblIndex, tbl_index_value(t, index, active, port));
    rd(RegTblData);
  endtask

  function automatic int random_index(int t);
    return draw(0, int'(table_size(t)) - 1);
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_reset_values();
    rd(RegId);
    rd(RegConfig);
    rd(RegBuild);
    rd(RegOwn);
    rd(RegStatus);
    rd(RegSwap);
    rd(RegTblIndex);
    for (int p = 0; p < P; p++) begin
      rd(reg_port_cfg(p));
      rd(reg_port_far(p));
    end
    for (int t = 0; t < 3; t++) begin
      table_read(t, 0, 1'b0, 0);
      table_read(t, int'(table_size(t)) - 1, 1'b1, P - 1);
    end

    // header offsets against Table 10
    for (int r = 0; r < int'(NumSettings); r++) begin
      if (setting_addr(setting_reg_e'(r)) != SpecSettingAddrs[r]) begin
        fail($sformatf(
             "header places %s at 0x%04h, specified 0x%04h",
             SettingNames[r],
             setting_addr(
                 setting_reg_e'(r)
             ),
             SpecSettingAddrs[r]
             ));
      end
    end
    check_commit_header();
    if (regs_header_offset(
            HeaderErrBase
        ) != 'h0A24 || regs_header_offset(
            HeaderErrLast
        ) != 'h0BFF || regs_header_offset(
            HeaderCounterBase
        ) != 'h1000) begin
      fail("header error or counter range differs from Table 10");
    end

    for (int r = 0; r < int'(NumSettings); r++) rd(setting_addr(setting_reg_e'(r)));
    check_err_header();
    for (int r = 0; r < int'(NumErrRegs); r++) rd(SpecErrAddrs[r]);
    if (err_cfg.irq_enable != '0 || err_cfg.wd_limit != 8'd255 || err_cfg.wd_shift != 5'd12) begin
      fail("err_cfg_o differs from the IRQ_ENABLE and WD_CFG reset values");
    end
    check_mark_header();
    for (int r = 0; r < int'(MarkSets); r++) begin
      rd(reg_mark_k(r));
      rd(reg_mark_slope(r));
    end
    rd(reg_counter(0, 0, 1'b1));
    rd(reg_counter(P - 1, SpecCounters - 1));
    rd(RegCommit);
    rd(RegCommit + 16'(4 * (P - 1)));
    check_outputs();
  endtask

  // COMMIT offsets and fields, ADAPT_LIMIT field and reset
  task automatic check_commit_header();
    for (int p = 0; p < int'(CommitPorts); p++) begin
      if (regs_commit_offset(p) != int'(RegCommit) + 4 * p) begin
        fail($sformatf("header places COMMIT[%0d] at 0x%04h", p, regs_commit_offset(p)));
      end
    end
    if (regs_commit_shift(
            0
        ) != 0 || 32'(regs_commit_mask(
            0
        )) != 32'h0000_FFFF || regs_commit_shift(
            1
        ) != 16 || 32'(regs_commit_mask(
            1
        )) != 32'hFFFF_0000) begin
      fail("header COMMIT fields differ from Table 10");
    end
    if (regs_header_shift(FldCommitLimit) != 0 || field_mask(FldCommitLimit) != 32'h0000_FFFF) begin
      fail("header ADAPT_LIMIT field differs from Table 10");
    end
    if (!(P == 64 && ResetAdaptLimit == 256 || P == 16 && ResetAdaptLimit == 64 ||
          P == 4 && ResetAdaptLimit == 10)) begin
      fail($sformatf("commit limit reset %0d for %0d ports", ResetAdaptLimit, P));
    end
    if (32'(regs_adapt_limit_reset(
            int'(Cfg.num_ports), int'(Cfg.row_buf_depth)
        )) != ResetAdaptLimit) begin
      fail($sformatf(
           "header resets ADAPT_LIMIT to %0d, specified %0d",
           regs_adapt_limit_reset(
               int'(Cfg.num_ports), int'(Cfg.row_buf_depth)
           ),
           ResetAdaptLimit
           ));
    end
  endtask

  // Header offsets, reset values and fields of the error block and counters
  task automatic check_err_header();
    for (int r = 0; r < int'(NumErrRegs); r++) begin
      if (regs_err_offset(r) != int'(SpecErrAddrs[r])) begin
        fail($sformatf(
             "header places error register %0d at 0x%04h, specified 0x%04h",
             r,
             regs_err_offset(
                 r
             ),
             SpecErrAddrs[r]
             ));
      end
      if (32'(regs_err_reset(r)) != SpecErrResets[r]) begin
        fail($sformatf(
             "header resets error register %0d to 0x%08h, specified 0x%08h",
             r,
             regs_err_reset(
                 r
             ),
             SpecErrResets[r]
             ));
      end
    end
    for (int f = 0; f < NumErrFields; f++) begin
      logic [31:0] mask;
      mask = ((32'h1 << SpecErrFieldWidth[f]) - 1) << SpecErrFieldLsb[f];
      if (regs_err_shift(f) != SpecErrFieldLsb[f] || 32'(regs_err_mask(f)) != mask) begin
        fail($sformatf(
             "header field %0d at bit %0d mask 0x%08h, specified bit %0d mask 0x%08h",
             f,
             regs_err_shift(
                 f
             ),
             regs_err_mask(
                 f
             ),
             SpecErrFieldLsb[f],
             mask
             ));
      end
    end
    if (regs_counter_total() != int'(SpecCounters)) fail("header counter total differs");
    for (int p = 0; p < 64; p += 21) begin
      for (int k = 0; k < int'(SpecCounters); k++) begin
        if (regs_counter_offset(
                p, k, 0
            ) != int'(reg_counter(
                p, k
            )) || regs_counter_offset(
                p, k, 1
            ) != int'(reg_counter(
                p, k, 1'b1
            ))) begin
          fail($sformatf("header offset of counter %0d of port %0d differs from Table 10", k, p));
        end
      end
    end
  endtask

  // MARK offsets, fields, reset values and reserved range, and counter 15
  task automatic check_mark_header();
    for (int r = 0; r < int'(MarkSets); r++) begin
      if (regs_mark_offset(
              r, 0
          ) != int'(reg_mark_k(
              r
          )) || regs_mark_offset(
              r, 1
          ) != int'(reg_mark_slope(
              r
          ))) begin
        fail($sformatf(
             "header places MARK_K[%0d] at 0x%04h and MARK_SLOPE[%0d] at 0x%04h",
             r,
             regs_mark_offset(
                 r, 0
             ),
             r,
             regs_mark_offset(
                 r, 1
             )
             ));
      end
    end
    if (regs_mark_reset(0) != 0 || regs_mark_reset(1) != 0) fail("header MARK reset values differ");
    for (int f = 0; f < int'(NumMarkFields); f++) begin
      logic [31:0] mask;
      mask = 32'(((64'h1 << SpecMarkFieldWidth[f]) - 1) << SpecMarkFieldLsb[f]);
      if (regs_mark_shift(f) != SpecMarkFieldLsb[f] || 32'(regs_mark_mask(f)) != mask) begin
        fail($sformatf(
             "header MARK field %0d at bit %0d mask 0x%08h, specified bit %0d mask 0x%08h",
             f,
             regs_mark_shift(
                 f
             ),
             regs_mark_mask(
                 f
             ),
             SpecMarkFieldLsb[f],
             mask
             ));
      end
    end
    if (32'(regs_mark_mask(
            MarkFldKmin
        ) | regs_mark_mask(
            MarkFldKmax
        ) | regs_mark_mask(
            MarkFldEnable
        )) != MaskMarkK || 32'(regs_mark_mask(
            MarkFldSlope
        )) != MaskMarkSlope) begin
      fail("header MARK masks differ from the testbench masks");
    end
    if (regs_mark_range(
            0
        ) != int'(RegMarkK) || regs_mark_range(
            1
        ) != int'(RegMarkReserved) || regs_mark_range(
            2
        ) != int'(RegMarkLast)) begin
      fail("header MARK block or its reserved range differs from Table 10");
    end
    if (regs_counter_marked() != int'(MarkedCounter) || int'(CntMarked) != int'(MarkedCounter)) begin
      fail("marked counter index differs from Table 10a");
    end
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    for (int n = 0; n < 4; n++) begin
      value = $urandom;
      wr(RegOwn, value);
      rd(RegOwn);
      value = $urandom;
      wr(RegTblIndex, value);
      rd(RegTblIndex);
    end
    wr(RegOwn, 32'hFFFF_FFFF);
    rd(RegOwn);
    wr(RegTblIndex, 32'hFFFF_FFFF);
    rd(RegTblIndex);
    for (int p = 0; p < P; p++) begin
      wr(reg_port_cfg(p), $urandom);
      wr(reg_port_far(p), $urandom);
    end
    check_outputs();
    for (int p = 0; p < P; p++) begin
      rd(reg_port_cfg(p));
      rd(reg_port_far(p));
    end
    wr(reg_port_cfg(P - 1), 32'hFFFF_FFFF);
    wr(reg_port_far(P - 1), 32'hFFFF_FFFF);
    rd(reg_port_cfg(P - 1));
    rd(reg_port_far(P - 1));
    wr(RegSwap, 32'hFFFF_FFFE);
    rd(RegSwap);
    check_outputs();
  endtask

  task automatic test_errors();
    wr(RegOwn, 32'h0005_0123);
    wr(reg_port_cfg(1), 32'h0040_0002);
    for (int t = 0; t < 3; t++) table_write(t, 1, 8'h80 | 8'(t + 3));

    // alignment and strobes
    for (int offset = 1; offset < 4; offset++) begin
      apb_expect_error(1'b1, RegOwn + 16'(offset), 32'hFFFF_FFFF);
      apb_expect_error(1'b0, RegOwn + 16'(offset), 32'h0);
      apb_expect_error(1'b1, reg_port_cfg(1) + 16'(offset), 32'hFFFF_FFFF);
    end
    for (int strb = 0; strb < 15; strb++) begin
      apb_expect_error(1'b1, RegOwn, 32'hFFFF_FFFF, 4'(strb));
      apb_expect_error(1'b1, reg_port_far(1), 32'hFFFF_FFFF, 4'(strb));
    end
    wr(RegTblIndex, tbl_index_value(0, 2, 1'b0, 0));
    apb_expect_error(1'b1, RegTblData, 32'h0000_0081, 4'h7);
    apb_expect_error(1'b1, RegSwap, 32'h1, 4'hE);

    // read-only registers
    apb_expect_error(1'b1, RegId, 32'hFFFF_FFFF);
    apb_expect_error(1'b1, RegConfig, 32'hFFFF_FFFF);
    apb_expect_error(1'b1, RegBuild, 32'hFFFF_FFFF);
    apb_expect_error(1'b1, RegStatus, 32'hFFFF_FFFF);

    // unlisted addresses and reserved blocks
    foreach (UnlistedAddrs[i]) begin
      apb_expect_error(1'b1, UnlistedAddrs[i], 32'hFFFF_FFFF);
      apb_expect_error(1'b0, UnlistedAddrs[i], 32'h0);
    end

    // port index beyond the build
    for (int p = P; p < 64; p += (p < P + 2 ? 1 : 7)) begin
      apb_expect_error(1'b1, reg_port_cfg(p), 32'h3);
      apb_expect_error(1'b1, reg_port_far(p), 32'h3FF);
      apb_expect_error(1'b0, reg_port_cfg(p), 32'h0);
      apb_expect_error(1'b0, reg_port_far(p), 32'h0);
    end

    // table index, table select and read port
    for (int t = 0; t < 3; t++) begin
      wr(RegTblIndex, tbl_index_value(t, int'(table_size(t)), 1'b0, 0));
      apb_expect_error(1'b1, RegTblData, 32'h0000_0085);
      apb_expect_error(1'b0, RegTblData, 32'h0);
      wr(RegTblIndex, tbl_index_value(t, 1023, 1'b1, 0));
      apb_expect_error(1'b1, RegTblData, 32'h0000_0085);
      apb_expect_error(1'b0, RegTblData, 32'h0);
      if (P < 64) begin
        wr(RegTblIndex, tbl_index_value(t, 1, 1'b0, P));
        apb_expect_error(1'b0, RegTblData, 32'h0);
      end
      if (P < 64) begin
        wr(RegTblIndex, tbl_index_value(t, 1, 1'b1, 63));
        apb_expect_error(1'b0, RegTblData, 32'h0);
      end
    end
    wr(RegTblIndex, tbl_index_value(3, 1, 1'b0, 0));
    apb_expect_error(1'b1, RegTblData, 32'h0000_0085);
    apb_expect_error(1'b0, RegTblData, 32'h0);

    // adaptive and power settings, then the error block
    for (int r = 0; r < int'(NumSettings); r++) wr(setting_addr(setting_reg_e'(r)), $urandom);
    for (int r = 0; r < int'(NumSettings); r++) begin
      logic [15:0] addr;
      addr = setting_addr(setting_reg_e'(r));
      for (int offset = 1; offset < 4; offset++) begin
        apb_expect_error(1'b1, addr + 16'(offset), ~ref_setting[r]);
        apb_expect_error(1'b0, addr + 16'(offset), 32'h0);
      end
      for (int strb = 0; strb < 15; strb++) begin
        apb_expect_error(1'b1, addr, ~ref_setting[r], 4'(strb));
      end
    end
    for (
        int addr = regs_header_offset(HeaderErrBase);
        addr <= regs_header_offset(HeaderErrLast);
        addr += 'h1FC
    ) begin
      apb_expect_error(1'b1, 16'(addr), 32'hFFFF_FFFF);
      apb_expect_error(1'b0, 16'(addr), 32'h0);
    end
    apb_expect_error(1'b0, 16'(regs_header_offset(HeaderErrLast) - 3), 32'h0);

    // read-only error registers, counters and the counter range
    for (int r = int'(ErrEccCapture); r < int'(NumErrRegs); r++) begin
      apb_expect_error(1'b1, SpecErrAddrs[r], 32'hFFFF_FFFF);
    end
    for (int k = 0; k < 16; k++) begin
      apb_expect_error(1'b1, reg_counter(0, k), 32'h0);
      apb_expect_error(1'b1, reg_counter(P - 1, k, 1'b1), 32'hFFFF_FFFF);
    end
    for (int p = P; p < 64; p += (p < P + 2 ? 1 : 9)) begin
      apb_expect_error(1'b0, reg_counter(p, 0), 32'h0);
      apb_expect_error(1'b0, reg_counter(p, 15), 32'h0);
      apb_expect_error(1'b0, reg_counter(p, 15, 1'b1), 32'h0);
    end
    for (int p = 0; p < P; p += 5) begin
      apb_expect_error(1'b0, reg_counter(p, 3) + 16'h1, 32'h0);
      apb_expect_error(1'b0, reg_counter(p, 15) + 16'h2, 32'h0);
    end
    for (int offset = 1; offset < 4; offset++) begin
      apb_expect_error(1'b1, RegIrqEnable + 16'(offset), 32'hFFFF_FFFF);
      apb_expect_error(1'b1, RegIrqStatus + 16'(offset), 32'hFFFF_FFFF);
    end
    for (int strb = 0; strb < 15; strb++) begin
      apb_expect_error(1'b1, RegIrqStatus, 32'hFFFF_FFFF, 4'(strb));
      apb_expect_error(1'b1, RegWdCfg, 32'h0, 4'(strb));
    end
    check_err_outputs();

    // nothing changed
    check_outputs();
    for (int r = 0; r < int'(NumSettings); r++) rd(setting_addr(setting_reg_e'(r)));
    rd(RegOwn);
    rd(reg_port_cfg(1));
    rd(reg_port_far(1));
    for (int t = 0; t < 3; t++) begin
      table_read(t, 1, 1'b0, 0);
      table_read(t, 2, 1'b0, P - 1);
    end
    rd(RegStatus);
  endtask

  task automatic test_not_ready();
    // during core reset
    @(negedge clk);
    rst_n_raw = 1'b0;
    apb_expect_error(1'b0, RegId, 32'h0);
    apb_expect_error(1'b1, RegOwn, 32'h0001_0001);
    rst_n_raw = 1'b1;

    // during the sweep, starting in the first cycle after reset
    apb_expect_error(1'b0, RegId, 32'h0);
    apb_expect_error(1'b1, RegOwn, 32'h0001_0001);
    apb_expect_error(1'b1, reg_port_cfg(0), 32'h0000_0003);
    apb_expect_error(1'b0, RegStatus, 32'h0);
    apb_expect_error(1'b1, RegSwap, 32'h1);
    apb_expect_error(1'b1, RegTblData, 32'h81);
    if (!sweep_busy[0]) fail("sweep ended before the accesses, test too slow");

    // first access after the sweep ends
    while (sweep_busy[0]) @(posedge clk);
    rd(RegId);
    rd(RegOwn);
    rd(reg_port_cfg(0));
    rd(RegStatus);
    check_outputs();
  endtask

  task automatic test_swap_wait();
    logic [31:0] rdata;
    bit          err;
    copy_min = 250;
    copy_max = 400;
    table_write(0, 7, 8'h85);
    wr(RegSwap, 32'h1);
    check_outputs();
    if (!model_copy_busy) fail("copy too short for the test");
    apb_raw(1'b0, RegStatus, 32'h0, 4'h0, rdata, err);
    if (err || rdata != 32'h6)
      fail($sformatf("STATUS 0x%08h during the copy, expected 0x6", rdata));

    // second swap waits for the copy
    wr(RegSwap, 32'h1);
    if (last_done_time < copy_end_time || swap_pulses != 2) fail("second swap did not wait");
    check_outputs();
    wait_copy_done();
    rd(RegStatus);
    table_read(0, 7, 1'b1, 3);
    table_read(0, 7, 1'b0, 5);

    // swaps back to back
    copy_min = 5;
    copy_max = 90;
    for (int n = 0; n < 6; n++) wr(RegSwap, 32'h1);
    wait_copy_done();
    rd(RegStatus);
    check_outputs();
  endtask

  task automatic test_table_write_wait();
    copy_min = 200;
    copy_max = 300;
    table_write(1, 3, 8'h81);
    wr(RegSwap, 32'h1);
    if (!model_copy_busy) fail("copy too short for the test");
    wr(RegTblIndex, tbl_index_value(2, 9, 1'b0, 0));
    wr(RegTblData, 32'h0000_0086);
    if (last_done_time < copy_end_time) fail("table write did not wait for the copy");
    check_outputs();
    table_read(2, 9, 1'b0, P - 1);
    table_read(2, 9, 1'b1, 0);
    table_read(1, 3, 1'b1, 2);
    table_read(1, 3, 1'b0, 2);
    wr(RegSwap, 32'h1);
    wait_copy_done();
    table_read(2, 9, 1'b1, 1);
    check_outputs();
  endtask

  task automatic test_table_read();
    copy_min = 3;
    copy_max = 30;
    for (int n = 0; n < 40; n++) begin
      int t;
      t = draw(0, 2);
      table_write(t, random_index(t), 8'($urandom));
    end
    wr(RegSwap, 32'h1);
    for (int n = 0; n < 10; n++) begin
      int t;
      t = draw(0, 2);
      table_write(t, random_index(t), 8'($urandom));
    end
    read_delay_min = 1;
    read_delay_max = 200;
    for (int n = 0; n < 60; n++) begin
      int t;
      t = draw(0, 2);
      table_read(t, random_index(t), 1'($urandom), draw(0, P - 1));
    end
    for (int t = 0; t < 3; t++) begin
      for (int i = 0; i < 4; i++) table_read(t, i, 1'b0, i);
    end
    if (rd_pulses == 0) fail("no table read reached a port");
    check_outputs();
  endtask

  task automatic test_core_reset_wait();
    logic [31:0] rdata;
    bit          err;
    copy_min = 2000;
    copy_max = 3000;
    wr(RegOwn, 32'h0003_0011);
    wr(RegSwap, 32'h1);
    wr(RegTblIndex, tbl_index_value(0, 4, 1'b0, 0));

    // table write waits for the copy, core reset meets it
    fork
      apb_raw(1'b1, RegTblData, 32'h0000_0084, 4'hF, rdata, err);
      begin
        repeat (200) @(posedge clk);
        core_reset_pulse(100);
      end
    join
    if (!err) fail("waiting access completed without PSLVERR across a core reset");
    if (last_done_time > core_release_time) fail("waiting access hung while the core was in reset");
    if (wr_pulses != 0) fail("table write issued after the core reset");

    // table read waiting for its response
    wait_ready();
    copy_min = 5;
    copy_max = 10;
    read_delay_min = 3000;
    read_delay_max = 3000;
    wr(RegTblIndex, tbl_index_value(1, 2, 1'b1, 1));
    fork
      apb_raw(1'b0, RegTblData, 32'h0, 4'h0, rdata, err);
      begin
        repeat (300) @(posedge clk);
        core_reset_pulse(100);
      end
    join
    if (!err) fail("waiting table read completed without PSLVERR across a core reset");
    if (last_done_time > core_release_time)
      fail("waiting table read hung while the core was in reset");

    // first access after the core reset, then normal service
    apb_expect_error(1'b0, RegOwn, 32'h0);
    wait_ready();
    read_delay_min = 1;
    read_delay_max = 10;
    rd(RegOwn);
    rd(RegTblIndex);
    table_read(0, 4, 1'b0, 0);
    table_write(0, 4, 8'h84);
    table_read(0, 4, 1'b0, 0);
    check_outputs();
  endtask

  // presetn pulse at a chosen point of access A, then access B at once
  task automatic apb_reset_during(bit write_a, logic [15:0] addr_a, logic [31:0] data_a,
                                  int cut_cycles, int hold_cycles);
    logic [31:0] rdata;
    bit          err;
    apb_abort = 1'b0;
    fork
      apb_raw(write_a, addr_a, data_a, 4'hF, rdata, err);
      begin
        repeat (cut_cycles) @(posedge pclk);
        @(negedge pclk);
        presetn_raw = 1'b0;
        apb_abort   = 1'b1;
        apb_req     = '0;
      end
    join
    repeat (hold_cycles) @(negedge pclk);
    presetn_raw = 1'b1;
    apb_abort   = 1'b0;
  endtask

  // Reads an address that an abandoned write may or may not have reached,
  // accepts either value and takes it into the model.
  task automatic settle_abandoned(logic [15:0] addr, logic [31:0] old_value, logic [31:0] new_value,
                                  logic [31:0] mask);
    logic [31:0] rdata;
    bit          err;
    apb_raw(1'b0, addr, 32'h0, 4'h0, rdata, err);
    if (err) fail($sformatf("read 0x%04h after an APB reset failed", addr));
    if (rdata != (old_value & mask) && rdata != (new_value & mask)) begin
      fail($sformatf(
           "0x%04h reads 0x%08h, neither old 0x%08h nor new 0x%08h",
           addr,
           rdata,
           old_value & mask,
           new_value & mask
           ));
    end
    if (rdata == (new_value & mask)) begin
      void'(ref_access(1'b1, addr, new_value, 4'hF, rdata, 1'b1));
    end
  endtask

  task automatic test_apb_reset();
    wr(RegOwn, 32'h0007_0155);
    wr(reg_port_cfg(2), 32'h0011_0001);
    for (int cut = 0; cut < 24; cut++) begin
      logic [31:0] old_far;
      logic [31:0] new_far;
      int          hold;
      hold    = draw(1, 6);
      old_far = ref_port_far[2];
      new_far = 32'($urandom);

      // A writes PORT_FAR[2], B reads OWN in the first cycle after release
      apb_reset_during(1'b1, reg_port_far(2), new_far, cut, hold);
      rd(RegOwn);
      settle_abandoned(reg_port_far(2), old_far, new_far, MaskPortFar);

      // A reads, B writes
      apb_reset_during(1'b0, RegOwn, 32'h0, cut, hold);
      wr(reg_port_cfg(2), 32'($urandom));
      rd(reg_port_cfg(2));
      rd(RegOwn);
    end
    check_outputs();
  endtask

  // The abandoned write waits hundreds of cycles for the copy while presetn is
  // pulsed, and access B must finish with its own result.
  task automatic test_abandoned_write();
    copy_min = 300;
    copy_max = 500;
    for (int n = 0; n < 6; n++) begin
      logic [ 7:0] old_entry;
      logic [ 7:0] new_entry;
      logic [31:0] rdata;
      int          index;
      int          variant;
      bit          err;

      index   = random_index(0);
      variant = n % 3;
      wr(RegOwn, 32'($urandom) | 32'h1);
      wr(RegSwap, 32'h1);
      wr(RegTblIndex, tbl_index_value(0, index, 1'b0, draw(0, P - 1)));
      old_entry = ref_table[!ref_active][0][index];
      new_entry = 8'h80 | 8'(draw(0, 63));
      if (!model_copy_busy) fail("copy too short for the test");

      apb_reset_during(1'b1, RegTblData, {24'h0, new_entry}, 20, draw(1, 6));
      if (!model_copy_busy) fail("copy ended before the APB reset");

      unique case (variant)
        0: rd(RegOwn);
        1: wr(RegOwn, 32'($urandom));
        default: wr(RegTblIndex, tbl_index_value(1, 5, 1'b0, 0));
      endcase
      if (model_copy_busy || last_done_time < copy_end_time) begin
        fail("access B completed before the abandoned write");
      end
      unique case (variant)
        0: rd(RegOwn);
        1: rd(RegOwn);
        default: begin
          wr(RegTblData, 32'h0000_0080 | 32'(n));
          table_read(1, 5, 1'b0, P - 1);
        end
      endcase

      // the abandoned write may have landed
      wr(RegTblIndex, tbl_index_value(0, index, 1'b0, draw(0, P - 1)));
      apb_raw(1'b0, RegTblData, 32'h0, 4'h0, rdata, err);
      if (err) fail("table read after an APB reset failed");
      if (rdata[7:0] != (old_entry & 8'hBF) && rdata[7:0] != new_entry) begin
        fail($sformatf(
             "entry %0d reads 0x%02h, neither old 0x%02h nor new 0x%02h",
             index,
             rdata[7:0],
             old_entry,
             new_entry
             ));
      end
      if (rdata[7:0] == new_entry) begin
        ref_table[!ref_active][0][index] = new_entry;
        ref_wr_pulses++;
      end
      check_outputs();
    end
  endtask

  // Every bit of every field, alone and together, read back and at the outputs
  task automatic test_settings();
    for (int r = 0; r < int'(NumSettings); r++) begin
      setting_reg_e        id;
      logic         [15:0] addr;
      logic         [31:0] rdata;
      bit                  err;
      id   = setting_reg_e'(r);
      addr = setting_addr(id);
      if (setting_mask(id) == '0) fail($sformatf("header gives %s no fields", SettingNames[r]));

      wr(addr, 32'hFFFF_FFFF);
      rd(addr);
      check_outputs();
      wr(addr, ~setting_mask(id));
      apb_raw(1'b0, addr, 32'h0, 4'h0, rdata, err);
      if (err || rdata != 32'h0) begin
        fail($sformatf("%s reads 0x%08h after a write of reserved bits", SettingNames[r], rdata));
      end
      check_outputs();

      for (int f = 0; f < int'(NumSettingFields); f++) begin
        setting_fld_e field;
        logic [31:0] mask;
        field = setting_fld_e'(f);
        if (field_register(field) != id) continue;
        mask = field_mask(field);
        for (int b = 0; b < 32; b++) begin
          if (mask[b]) begin
            wr(addr, 32'h1 << b);
            rd(addr);
            check_outputs();
          end
        end
        wr(addr, field_mask(field));
        rd(addr);
        check_outputs();
        wr(addr, field_to(field, $urandom) | ~setting_mask(id));
        rd(addr);
        check_outputs();
      end
      wr(addr, $urandom);
    end

    // writes to one register leave the others alone
    for (int r = 0; r < int'(NumSettings); r++) rd(setting_addr(setting_reg_e'(r)));
    rd(RegOwn);
    rd(reg_port_cfg(0));
    check_outputs();
  endtask

  // A core reset returns the settings to the header's reset values, also
  // when it meets a write to them
  task automatic test_settings_reset();
    for (int n = 0; n < 8; n++) begin
      logic [31:0] rdata;
      bit          err;
      int          target;
      for (int r = 0; r < int'(NumSettings); r++) begin
        logic [31:0] value;
        value = $urandom;
        if (((value ^ ref_setting[r]) & setting_mask(setting_reg_e'(r))) == '0) value = ~value;
        wr(setting_addr(setting_reg_e'(r)), value);
      end
      check_outputs();

      target = draw(0, int'(NumSettings) - 1);
      fork
        apb_raw(1'b1, setting_addr(setting_reg_e'(target)), $urandom, 4'hF, rdata, err);
        begin
          repeat (draw(0, 12)) @(posedge clk);
          core_reset_pulse(draw(3, 20));
        end
        begin
          @(negedge rst_n);
          @(negedge clk);
          check_setting_outputs();
        end
      join
      wait_ready();
      for (int r = 0; r < int'(NumSettings); r++) rd(setting_addr(setting_reg_e'(r)));
      check_outputs();
    end
  endtask

  task automatic test_random();
    copy_min = 1;
    copy_max = 150;
    read_delay_min = 1;
    read_delay_max = 40;
    for (int n = 0; n < 400; n++) begin
      int          kind;
      int          p;
      int          t;
      logic [15:0] addr;
      kind = draw(0, 15);
      p    = draw(0, P - 1);
      t    = draw(0, 3);
      unique case (kind)
        0: rd(16'(draw(0, 15) * 4));
        1: wr(RegOwn, $urandom);
        2: wr(RegSwap, 32'(draw(0, 1)));
        3:
        wr(RegTblIndex, tbl_index_value(
           t, draw(0, 1023) % (table_size(t) + 2), 1'($urandom), draw(0, P + 1)));
        4: wr(RegTblData, $urandom);
        5: rd(RegTblData);
        6: wr(draw(0, 1) == 1 ? reg_port_cfg(p) : reg_port_far(p), $urandom);
        7: rd(draw(0, 1) == 1 ? reg_port_cfg(p) : reg_port_far(p));
        8: begin
          addr = 16'($urandom);
          apb_check(1'b0, addr, 32'h0);
        end
        9: begin
          addr = 16'($urandom) & 16'h0FFC;
          apb_check(1'b1, addr, $urandom, 4'($urandom));
        end
        10: rd(RegStatus);
        12: wr(setting_addr(setting_reg_e'(draw(0, int'(NumSettings) - 1))), $urandom);
        13: rd(setting_addr(setting_reg_e'(draw(0, int'(NumSettings) - 1))));
        14: wr(draw(0, 1) == 1 ? reg_mark_slope(t % 3) : reg_mark_k(t % 3), $urandom);
        15: rd(draw(0, 1) == 1 ? reg_mark_slope(t % 3) : reg_mark_k(t % 3));
        default: begin
          wr(RegTblIndex, tbl_index_value(t % 3, random_index(t % 3), 1'($urandom), p));
          rd(RegTblData);
        end
      endcase
    end
    wait_copy_done();
    rd(RegStatus);
    check_outputs();
  endtask

  // --------------------------------------------------------------------------
  // Marking settings
  // --------------------------------------------------------------------------
  // A written value must be at mark_cfg_o by the time its access completes.
  task automatic mark_write(logic [15:0] addr, logic [31:0] value);
    wr(addr, value);
    check_mark_outputs();
  endtask

  task automatic read_mark_regs();
    for (int r = 0; r < int'(MarkSets); r++) begin
      rd(reg_mark_k(r));
      rd(reg_mark_slope(r));
    end
  endtask

  task automatic test_mark_regs();
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] rdata;
    bit          err;

    // reset values
    read_mark_regs();
    check_mark_outputs();

    // every bit alone, every field at once and the reserved bits alone
    for (int r = 0; r < int'(MarkSets); r++) begin
      for (int slope = 0; slope < 2; slope++) begin
        addr = slope == 1 ? reg_mark_slope(r) : reg_mark_k(r);
        mask = slope == 1 ? MaskMarkSlope : MaskMarkK;
        for (int b = 0; b < 32; b++) begin
          mark_write(addr, 32'h1 << b);
          rd(addr);
        end
        mark_write(addr, 32'hFFFF_FFFF);
        rd(addr);
        mark_write(addr, ~mask);
        rd(addr);
        mark_write(addr, $urandom);
      end
    end
    read_mark_regs();
    check_outputs();

    // distinct sets, then random accesses across them
    for (int r = 0; r < int'(MarkSets); r++) begin
      mark_write(reg_mark_k(r), {1'b1, 15'($urandom), 8'(16 * r + 32), 8'(16 * r + 8)});
      mark_write(reg_mark_slope(r), {16'($urandom), 16'(r + 1) << 12});
    end
    read_mark_regs();
    for (int n = 0; n < 60; n++) begin
      int r;
      r    = draw(0, int'(MarkSets) - 1);
      addr = draw(0, 1) == 1 ? reg_mark_slope(r) : reg_mark_k(r);
      if (draw(0, 1) == 1) mark_write(addr, $urandom);
      else rd(addr);
    end
    check_outputs();

    // reserved neighbours and the reserved rest of the block
    for (int a = int'(RegMarkReserved); a <= int'(RegMarkLast); a += 'h7C) begin
      apb_expect_error(1'b1, 16'(a), 32'hFFFF_FFFF);
      apb_expect_error(1'b0, 16'(a), 32'h0);
    end
    apb_expect_error(1'b1, RegMarkK - 16'h4, 32'hFFFF_FFFF);
    apb_expect_error(1'b0, RegMarkK - 16'h4, 32'h0);
    apb_expect_error(1'b1, RegMarkReserved, 32'hFFFF_FFFF);
    apb_expect_error(1'b0, RegMarkReserved, 32'h0);
    apb_expect_error(1'b0, 16'(RegMarkLast - 3), 32'h0);

    // misaligned and partial accesses
    for (int r = 0; r < int'(MarkSets); r++) begin
      for (int slope = 0; slope < 2; slope++) begin
        addr = slope == 1 ? reg_mark_slope(r) : reg_mark_k(r);
        for (int offset = 1; offset < 4; offset++) begin
          apb_expect_error(1'b1, addr + 16'(offset), 32'hFFFF_FFFF);
          apb_expect_error(1'b0, addr + 16'(offset), 32'h0);
        end
        for (int strb = 0; strb < 15; strb++) begin
          apb_expect_error(1'b1, addr, 32'hFFFF_FFFF, 4'(strb));
        end
      end
    end
    check_mark_outputs();
    read_mark_regs();

    // an APB reset alone leaves the sets as written
    apb_reset_during(1'b0, reg_mark_k(1), 32'h0, 2, 3);
    read_mark_regs();
    check_outputs();

    // a core reset clears them, also when it meets a write to them
    for (int n = 0; n < 4; n++) begin
      for (int r = 0; r < int'(MarkSets); r++) begin
        mark_write(reg_mark_k(r), $urandom | 32'h8000_0101);
        mark_write(reg_mark_slope(r), $urandom | 32'h0000_0001);
      end
      fork
        apb_raw(1'b1, draw(0, 1) == 1 ? reg_mark_slope(n % MarkSets) : reg_mark_k(n % MarkSets),
                $urandom, 4'hF, rdata, err);
        begin
          repeat (draw(0, 12)) @(posedge clk);
          core_reset_pulse(draw(3, 20));
        end
        begin
          @(negedge rst_n);
          @(negedge clk);
          check_mark_outputs();
        end
      join
      apb_expect_error(1'b1, reg_mark_k(0), 32'h8000_0303);
      apb_expect_error(1'b0, reg_mark_slope(2), 32'h0);
      wait_ready();
      read_mark_regs();
      check_outputs();
    end
  endtask

  // --------------------------------------------------------------------------
  // Error block registers
  // --------------------------------------------------------------------------
  function automatic err_status_t random_status();
    err_status_t status;
    status = err_status_t'({$urandom, $urandom, $urandom, $urandom});
    return status;
  endfunction

  task automatic read_err_regs();
    for (int r = 0; r < int'(NumErrRegs); r++) rd(SpecErrAddrs[r]);
  endtask

  task automatic test_err_regs();
    logic [31:0] rdata;
    bit          err;

    // captures and cause bits as driven, field by field
    for (int n = 0; n < 24; n++) begin
      @(negedge clk);
      err_status = random_status();
      read_err_regs();
    end
    for (int b = 0; b < $bits(err_status_t); b++) begin
      @(negedge clk);
      err_status = err_status_t'(1) << b;
      read_err_regs();
    end
    @(negedge clk);
    err_status = '1;
    read_err_regs();

    // IRQ_STATUS is written one to clear, one pulse per write
    for (int b = 0; b < 8; b++) begin
      wr(RegIrqStatus, 32'h1 << b);
      read_err_regs();
    end
    @(negedge clk);
    err_status = '1;
    wr(RegIrqStatus, 32'h0);
    wr(RegIrqStatus, 32'hFFFF_FFE0);
    rd(RegIrqStatus);
    wr(RegIrqStatus, 32'hFFFF_FFFF);
    read_err_regs();
    for (int n = 0; n < 12; n++) begin
      @(negedge clk);
      err_status = random_status();
      wr(RegIrqStatus, $urandom);
      read_err_regs();
    end
    check_outputs();

    // enable and watchdog settings
    for (int b = 0; b < 32; b++) begin
      wr(RegIrqEnable, 32'h1 << b);
      wr(RegWdCfg, 32'h1 << b);
      check_outputs();
    end
    for (int n = 0; n < 16; n++) begin
      wr(RegIrqEnable, $urandom);
      wr(RegWdCfg, $urandom);
      rd(RegIrqEnable);
      rd(RegWdCfg);
      check_outputs();
    end

    // a core reset returns the settings, also when it meets a write to them
    wr(RegIrqEnable, 32'h1F);
    wr(RegWdCfg, 32'h1234);
    fork
      apb_raw(1'b1, RegWdCfg, 32'h0777, 4'hF, rdata, err);
      begin
        repeat (draw(0, 6)) @(posedge clk);
        core_reset_pulse(draw(3, 10));
      end
    join
    @(negedge clk);
    check_err_outputs();

    // first access after the reset, then during and after the sweep
    apb_expect_error(1'b0, RegIrqEnable, 32'h0);
    apb_expect_error(1'b1, RegIrqStatus, 32'h1F);
    wait_ready();
    read_err_regs();
    wr(RegIrqEnable, 32'h15);
    rd(RegIrqEnable);
    check_outputs();
  endtask

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // Mode changes fall on a falling edge, so exactly cycles rising edges
  // sample the mode before the next change
  time events_time = 0;

  task automatic drive_events(inc_mode_e mode, int cycles = 0, int port = 0, int counter = 0);
    if ($time != events_time) @(negedge clk);
    inc_mode    = mode;
    inc_port    = port;
    inc_counter = counter;
    repeat (cycles) @(negedge clk);
    events_time = $time;
  endtask

  task automatic settle_counters();
    drive_events(IncOff, SettleCycles);
  endtask

  // Sets a counter through the RAM, with no increment on its way
  task automatic preload_counter(int p, int k, logic [63:0] value);
`ifndef ELH_NO_COUNTERS
    forever begin
      @(negedge clk);
      if (u_dut.g_counters.u_cnt.preload(p, k, value)) break;
    end
    model_count[p][k] = value;
`else
    fail($sformatf("preload of counter %0d of port %0d in a build without counters", k, p));
`endif
  endtask

  task automatic read_counter(int p, int k);
    rd(reg_counter(p, k));
    rd(reg_counter(p, k, 1'b1));
  endtask

  // A low-word read while the counter runs. The value must lie between the
  // counts at the start and at the end of the access, and the access must
  // complete in time. The high word then returns that snapshot's high half.
  task automatic read_counter_live(int p, int k);
    logic        [31:0] rdata;
    logic        [63:0] low_bound;
    logic        [63:0] high_bound;
    logic        [31:0] delta;
    int unsigned        start_cycle;
    bit                 err;
    low_bound   = model_count[p][k];
    start_cycle = clk_cycles;
    apb_raw(1'b0, reg_counter(p, k), 32'h0, 4'h0, rdata, err);
    high_bound = model_count[p][k];
    if (err) fail($sformatf("live read of counter %0d of port %0d failed", k, p));
    if (clk_cycles - start_cycle > CounterAccessCycles) begin
      fail($sformatf(
           "counter read took %0d core cycles, limit %0d",
           clk_cycles - start_cycle,
           CounterAccessCycles
           ));
    end
    delta = rdata - low_bound[31:0];
    if (64'(delta) > high_bound - low_bound) begin
      fail($sformatf(
           "counter %0d of port %0d reads 0x%08h, outside 0x%016h to 0x%016h",
           k,
           p,
           rdata,
           low_bound,
           high_bound
           ));
    end
    ref_snapshot = low_bound + 64'(delta);
    rd(reg_counter(draw(0, P - 1), draw(0, SpecCounters - 1), 1'b1));
  endtask

  // Every counter access of a build without counters fails
  task automatic check_no_counters();
    logic [31:0] rdata;
    bit          err;
    apb_raw(1'b0, RegBuild, 32'h0, 4'h0, rdata, err);
    if (err || rdata[2]) fail("BUILD reports counters in a build without them");
    for (int p = 0; p < 64; p += (p < P ? 1 : 13)) begin
      for (int k = 0; k < 16; k++) begin
        apb_expect_error(1'b0, reg_counter(p, k), 32'h0);
        apb_expect_error(1'b0, reg_counter(p, k, 1'b1), 32'h0);
      end
    end
  endtask

  // Every port raises every event in the same cycle, then random patterns
  task automatic test_counters();
    drive_events(IncAll, draw(900, 1100));
    drive_events(IncRandom, draw(2000, 3000));
    drive_events(IncAll, draw(1, 40));
    settle_counters();
    if (!Cfg.en_counters) begin
      check_no_counters();
      return;
    end
    for (int p = 0; p < P; p++) begin
      for (int k = 0; k < int'(SpecCounters); k++) read_counter(p, k);
    end
    for (int n = 0; n < 60; n++) read_counter(draw(0, P - 1), draw(0, SpecCounters - 1));
    check_outputs();
  endtask

  // Snapshot rule, carries into the high word and the wrap to zero
  task automatic test_counter_snapshot();
    if (!Cfg.en_counters) begin
      drive_events(IncRandom, 500);
      check_no_counters();
      return;
    end

    // high word before any low word since the reset
    preload_counter(0, 0, 64'h0000_0005_0000_0000);
    rd(reg_counter(0, 0, 1'b1));
    read_counter(0, 0);

    // distinct values in every slot of one port
    for (int k = 0; k < int'(SpecCounters); k++) begin
      preload_counter(1, k, {8'(k + 1), 24'($urandom), 32'($urandom)});
    end
    for (int k = 0; k < int'(SpecCounters); k++) read_counter(1, k);

    // carry into the high word and wrap to zero
    preload_counter(P - 1, 14, 64'h0000_0000_FFFF_FFF0);
    preload_counter(2, 7, 64'hFFFF_FFFF_FFFF_FFFA);
    drive_events(IncOne, 40, P - 1, 14);
    drive_events(IncOne, 10, 2, 7);
    settle_counters();
    if (model_count[P-1][14] != 64'h1_0000_0018 || model_count[2][7] != 64'h4) begin
      fail("increments of the carry test were not driven as planned");
    end
    read_counter(P - 1, 14);
    read_counter(2, 7);

    // the high word returns the last snapshot, whichever counter it came from
    preload_counter(3, 3, 64'h0000_0001_FFFF_FFFC);
    rd(reg_counter(3, 3));
    drive_events(IncOne, 10, 3, 3);
    settle_counters();
    rd(reg_counter(3, 3, 1'b1));
    rd(reg_counter(P - 2, 9, 1'b1));
    read_counter(3, 3);
    rd(reg_counter(4, 8));
    rd(reg_counter(3, 3, 1'b1));
    check_outputs();
  endtask

  // Counter 15 from its own increment bit, alone and beside the others
  task automatic test_counter_marked();
    int          port;
    int          cycles;
    logic [63:0] start_count;
    if (!Cfg.en_counters) begin
      drive_events(IncOne, 300, P - 1, MarkedCounter);
      settle_counters();
      check_no_counters();
      return;
    end

    // one port at a time, so its other counters stay at zero
    for (int n = 0; n < 4; n++) begin
      port = n == 0 ? P - 1 : draw(0, P - 1);
      cycles = draw(1, 700);
      start_count = model_count[port][MarkedCounter];
      drive_events(IncOne, cycles, port, MarkedCounter);
      settle_counters();
      if (model_count[port][MarkedCounter] != start_count + 64'(cycles)) begin
        fail("increments of counter 15 were not driven as planned");
      end
      for (int k = 0; k < int'(SpecCounters); k++) read_counter(port, k);
    end

    // carry into the high word and wrap to zero
    preload_counter(0, MarkedCounter, 64'h0000_0000_FFFF_FFF8);
    preload_counter(P - 1, MarkedCounter, 64'hFFFF_FFFF_FFFF_FFFD);
    drive_events(IncOne, 20, 0, MarkedCounter);
    drive_events(IncOne, 5, P - 1, MarkedCounter);
    settle_counters();
    if (model_count[0][MarkedCounter] != 64'h1_0000_000C ||
        model_count[P-1][MarkedCounter] != 64'h2) begin
      fail("increments of the counter 15 carry test were not driven as planned");
    end
    read_counter(0, MarkedCounter);
    read_counter(P - 1, MarkedCounter);

    // live reads while every counter of every port runs
    for (int n = 0; n < 40; n++) begin
      if (n % 20 == 10) drive_events(IncAll);
      if (n % 20 == 0) drive_events(IncRandom);
      read_counter_live(draw(0, P - 1), MarkedCounter);
    end
    settle_counters();
    for (int p = 0; p < P; p++) read_counter(p, MarkedCounter);
    check_outputs();
  endtask

  // Reads while every counter runs, also across the 32-bit carry
  task automatic test_counter_live();
    if (!Cfg.en_counters) begin
      drive_events(IncAll);
      check_no_counters();
      return;
    end
    for (int n = 0; n < 8; n++) begin
      preload_counter(draw(0, P - 1), draw(0, SpecCounters - 1), {32'($urandom), 32'hFFFF_FF00});
    end
    for (int n = 0; n < 80; n++) begin
      if (n % 20 == 10) drive_events(IncAll);
      if (n % 20 == 0) drive_events(IncRandom);
      read_counter_live(draw(0, P - 1), draw(0, SpecCounters - 1));
    end
    settle_counters();
    for (int n = 0; n < 20; n++) read_counter(draw(0, P - 1), draw(0, SpecCounters - 1));
    check_outputs();
  endtask

  // Core and APB resets with the counters running
  task automatic test_counter_reset();
    for (int n = 0; n < 3; n++) begin
      drive_events(IncAll, draw(100, 700));
      drive_events(IncRandom);
      core_reset_pulse(draw(1, 8));

      // first access after the reset, then the first one after the sweep
      apb_expect_error(1'b0, reg_counter(0, 1), 32'h0);
      while (!sweep_busy[0]) @(posedge clk);
      while (sweep_busy[0]) @(posedge clk);
      if (Cfg.en_counters) begin
        read_counter_live(draw(0, P - 1), draw(0, SpecCounters - 1));
      end else begin
        apb_expect_error(1'b0, reg_counter(0, 1), 32'h0);
      end
      settle_counters();
      if (Cfg.en_counters) begin
        for (int k = 0; k < int'(SpecCounters); k++) read_counter(n, k);
      end else begin
        check_no_counters();
      end
    end

    // an APB reset cuts a waiting counter read, which may still take its
    // snapshot, so the next access reads a low word
    for (int n = 0; n < 4; n++) begin
      apb_reset_during(1'b0, reg_counter(n, 2), 32'h0, draw(2, 24), draw(1, 6));
      rd(reg_counter(n + 1, 5));
      rd(reg_counter(n + 1, 5, 1'b1));
    end
    check_outputs();
  endtask

  // --------------------------------------------------------------------------
  // Committed counts and the commit limit
  // --------------------------------------------------------------------------
  function automatic logic [15:0] reg_commit(int p);
    return RegCommit + 16'(4 * p);
  endfunction

  task automatic test_commit_regs();
    logic [15:0] limit_addr;
    limit_addr = setting_addr(SetAdaptLimit);

    // Every port with values that change in every cycle, back to back on
    // one port, and with the values held
    for (int p = 0; p < P; p++) rd(reg_commit(p));
    for (int n = 0; n < 40; n++) rd(reg_commit(draw(0, P - 1)));
    for (int n = 0; n < 4; n++) rd(reg_commit(P - 1));
    commit_hold = 1'b1;
    for (int n = 0; n < 4; n++) rd(reg_commit(0));
    commit_hold = 1'b0;

    // Writes, partial and misaligned accesses, and ports beyond the build
    for (int p = 0; p < P; p += (P > 8 ? 3 : 1)) begin
      apb_expect_error(1'b1, reg_commit(p), 32'hFFFF_FFFF);
      apb_expect_error(1'b1, reg_commit(p), 32'h0, 4'h3);
      apb_expect_error(1'b0, reg_commit(p) + 16'h2, 32'h0);
      apb_expect_error(1'b1, reg_commit(p) + 16'h1, 32'h0);
    end
    for (int p = P; p < int'(CommitPorts); p++) begin
      apb_expect_error(1'b0, reg_commit(p), 32'h0);
      apb_expect_error(1'b1, reg_commit(p), 32'h1);
    end
    rd(reg_commit(P - 1));

    // The commit limit: reset value, its field alone, and writes between
    // COMMIT reads
    rd(limit_addr);
    check_outputs();
    foreach (CommitLimitValues[i]) begin
      wr(limit_addr, CommitLimitValues[i]);
      rd(limit_addr);
      rd(reg_commit(draw(0, P - 1)));
      check_outputs();
    end

    // An APB reset alone leaves the limit as written
    wr(limit_addr, 32'h0000_0077);
    apb_reset_during(1'b0, RegOwn, 32'h0, 2, 3);
    rd(limit_addr);
    rd(reg_commit(P - 1));
    check_outputs();

    // A core reset: COMMIT and ADAPT_LIMIT fail until the sweep ends, then
    // the limit reads its reset value
    wr(limit_addr, 32'h0000_0123);
    core_reset_pulse(draw(3, 10));
    apb_expect_error(1'b0, reg_commit(0), 32'h0);
    apb_expect_error(1'b0, limit_addr, 32'h0);
    apb_expect_error(1'b1, limit_addr, 32'h0000_0055);
    wait_ready();
    rd(reg_commit(1 % P));
    rd(limit_addr);
    check_outputs();
    if (commit_reads < P) fail($sformatf("%0d COMMIT reads checked", commit_reads));
  endtask

  // --------------------------------------------------------------------------
  // Resets against the handshake of the register bridge (Sections 3.3, 3.4)
  // --------------------------------------------------------------------------
  // These tests run with the clock periods of their plusargs. Every reset
  // they assert lies at least EdgeGap ps away from every clock edge, so that
  // no reset shares a time step with an edge. A failed check is printed as
  // a CASE line and the test goes on, so that one run gives every offset
  // that fails; the verdict then gives their number and the first of them.
  // The delays below are never zero, but Verilator cannot see that.
  /* verilator lint_off ZERODLY */
  localparam time EdgeGap = 5;
  // Core cycles from a core reset release to the checks after the sweep, and
  // to the start of the next trial
  localparam int unsigned TrialCheckCycles = SweepCycles + 12;
  localparam int unsigned TrialCycles = SweepCycles + 12 + 200;
  localparam int SweepCntPort = int'(P) - 1;
  localparam int SweepCntIndex = 3;
  localparam int unsigned SweepCntEvents = 37;
  localparam logic [31:0] SweepAdaptValue = 32'h1B2C_3D0E;

  typedef enum int {
    KindReadId,
    KindReadCounter,
    KindWriteAdapt,
    NumRstKinds
  } rst_kind_e;

  localparam string RstKindNames[NumRstKinds] = '{"read of ID", "read of CNT", "write of ADAPT"};

  // Result of the last apb_timed transfer
  bit                 timed_done = 1'b0;
  bit                 timed_err = 1'b0;
  logic        [31:0] timed_rdata = '0;
  time                timed_start = 0;
  time                timed_complete = 0;
  int unsigned        timed_complete_cycle = 0;
  // pclk cycles of the transfer with PSLVERR high and PREADY low
  int unsigned        timed_err_early = 0;

  time                grid_ps = 1;
  int unsigned        release_cycle = 0;
  int unsigned        case_count = 0;
  string              first_case = "";

  task automatic report_case(string text);
    string line;
    line = $sformatf(
        "%s seed %0d clk_ps %0d pclk_ps %0d pclk_phase_ps %0d: %s",
        test_name,
        seed,
        2 * clk_half,
        pclk_full,
        pclk_phase,
        text
    );
    case_count++;
    if (case_count == 1) first_case = line;
    $display("CASE %s", line);
  endtask

  // Least common multiple of the two periods, after which both clocks
  // repeat their edges
  function automatic time clock_grid();
    time a;
    time b;
    time t;
    a = 2 * clk_half;
    b = 2 * pclk_half;
    while (b != 0) begin
      t = a % b;
      a = b;
      b = t;
    end
    return (2 * clk_half) / a * (2 * pclk_half);
  endfunction

  function automatic bit near_edge(time t, time first, time half);
    time r;
    if (t < first) return first - t < EdgeGap;
    r = (t - first) % half;
    return r < EdgeGap || half - r < EdgeGap;
  endfunction

  // The first time from t on that lies EdgeGap ps away from every edge
  function automatic time off_edges(time t);
    while (near_edge(t, 0, clk_half) || near_edge(t, pclk_phase, pclk_half)) t += 7;
    return t;
  endfunction

  // Rising pclk edges since the last fall of rst_n. The sweeps keep every
  // core reset EdgeGap ps away from a pclk edge, so the two never meet.
  localparam int unsigned EdgeLogSize = 1 << 16;

  time pclk_rises_after_fall[$];

  always @(negedge rst_n) pclk_rises_after_fall.delete();
  always @(posedge pclk) begin
    if (pclk_rises_after_fall.size() < EdgeLogSize) pclk_rises_after_fall.push_back($time);
  end

  // Number of the rising pclk edge at t among those after rst_n fell, from
  // 1, 0 for an edge before the fall, and -1 for a time off the log
  function automatic int rise_number(time t);
    if (t < rst_fall_time) return 0;
    foreach (pclk_rises_after_fall[i]) if (pclk_rises_after_fall[i] == t) return i + 1;
    return -1;
  endfunction

  // PSLVERR with PRDATA 0 at the fourth or fifth edge after the fall, or in
  // the first access phase after the fifth. phase is the number of the first
  // edge that can end the access phase.
  function automatic bit refused_in_time(bit err, logic [31:0] rdata, int seen, int phase);
    if (!err || rdata != 32'h0) return 1'b0;
    if (phase > 5) return seen == phase;
    return (seen == 4 || seen == 5) && seen >= phase;
  endfunction

  // Band of a completing edge: 0 before the fall, 1 to 4 by its number, and
  // 5 for the fifth or a later edge
  function automatic int edge_band(int due);
    if (due <= 0) return 0;
    return due > 5 ? 5 : due;
  endfunction

  function automatic string edge_name(int number);
    return number > 0 ? $sformatf("edge %0d after the fall", number) : "an edge before the fall";
  endfunction

  function automatic string band_outcome(int band, string response);
    if (band < 4) return {"the whole response ", response, " at that edge"};
    if (band == 4) begin
      return {
        "the whole response ", response, " at that edge or PSLVERR 1 PRDATA 0 at edge 4 or 5"
      };
    end
    return "PSLVERR 1 PRDATA 0 at edge 4 or 5 or in the first access phase after edge 5";
  endfunction

  // Edge numbers of the undisturbed completing edge due, of the edge that
  // completed the last apb_timed transfer, and of the first edge that could
  // end its access phase. It waits until both edges are logged.
  task automatic number_edges(input time due, output int due_edge, output int seen_edge,
                              output int phase_edge);
    time logged;
    logged = due > timed_complete ? due : timed_complete;
    if (logged >= $time) #(logged - $time + 1);
    due_edge   = rise_number(due);
    seen_edge  = rise_number(timed_complete);
    phase_edge = rise_number(timed_start + 2 * pclk_full);
    if (due_edge < 0 || seen_edge < 0 || phase_edge < 0) begin
      fail($sformatf(
           "pclk edges at %0d, %0d or %0d ps missing from the %0d logged after rst_n fell at %0d ps",
           due,
           timed_complete,
           timed_start + 2 * pclk_full,
           pclk_rises_after_fall.size(),
           rst_fall_time
           ));
    end
  endtask

  // One transfer as apb_raw, with the response sampled 1 ps before each
  // rising pclk edge, so that the edge that completes the transfer is known
  // to the picosecond. timed_done stays 0 when apb_abort cuts it off.
  // Cycles with PSLVERR high and PREADY low are counted for the caller.
  task automatic apb_timed(input bit write, input logic [15:0] addr, input logic [31:0] wdata);
    int unsigned waited;
    timed_err_early = 0;
    timed_done      = 1'b0;
    timed_err       = 1'b0;
    timed_rdata     = '0;
    timed_complete  = 0;
    @(posedge pclk);
    timed_start = $time;
    if (apb_abort) return;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= write;
    apb_req.paddr   <= addr;
    apb_req.pwdata  <= write ? wdata : 32'h0;
    apb_req.pstrb   <= write ? 4'hF : 4'h0;
    apb_req.pprot   <= 3'(seed);
    @(posedge pclk);
    if (apb_abort) return;
    apb_req.penable <= 1'b1;
    waited = 0;
    forever begin
      @(negedge pclk);
      #(pclk_half - 1);
      if (apb_abort) return;
      if (apb_rsp.pready === 1'b1) break;
      if (apb_rsp.pslverr === 1'b1) timed_err_early++;
      waited++;
      if (waited > AccessTimeout) fail($sformatf("access to 0x%04h never completed", addr));
    end
    timed_rdata = apb_rsp.prdata;
    timed_err   = apb_rsp.pslverr;
    @(posedge pclk);
    if (apb_abort) return;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
    timed_complete       = $time;
    timed_complete_cycle = clk_cycles;
    last_done_time       = $time;
    timed_done           = 1'b1;
  endtask

  // Asserts the raw core reset at time t and releases it hold_cycles falling
  // clk edges later, at the first falling edge whose time is a multiple of
  // the clock grid, so that the time line after every release is the same.
  task automatic core_reset_at(time t, int hold_cycles);
    if (t > $time) #(t - $time);
    rst_n_raw = 1'b0;
    ref_reset();
    ref_wr_pulses   = 0;
    ref_swap_pulses = 0;
    repeat (hold_cycles) @(negedge clk);
    while ($time % grid_ps != 0) @(negedge clk);
    core_release_time = $time;
    wr_pulses         = 0;
    swap_pulses       = 0;
    rst_n_raw         = 1'b1;
    release_cycle     = clk_cycles;
  endtask

  task automatic wait_until_cycle(int unsigned cycle, string what);
    if (clk_cycles > cycle) begin
      fail($sformatf("%s ran %0d core cycles past its slot", what, clk_cycles - cycle));
    end
    while (clk_cycles < cycle) @(posedge clk);
  endtask

  // A rising pclk edge at the same time modulo the clock grid on every call
  task automatic align_to_grid();
    do @(posedge pclk); while ((($time - pclk_phase - pclk_half) % grid_ps) != 0);
  endtask

  // A read checked against the model, reported as a case when it differs.
  // The model then takes the value read, so that later checks stand alone.
  task automatic soft_read(logic [15:0] addr, string label);
    logic [31:0] rdata;
    logic [31:0] exp_rdata;
    logic [31:0] unused;
    bit          err;
    bit          exp_err;
    apb_raw(1'b0, addr, 32'h0, 4'h0, rdata, err);
    exp_err = ref_access(1'b0, addr, 32'h0, 4'h0, exp_rdata, 1'b0);
    if (err != exp_err || !err && rdata != exp_rdata) begin
      report_case($sformatf(
                  "%s: read of 0x%04h completed at cycle %0d, expected PSLVERR %0d PRDATA 0x%08h, seen PSLVERR %0d PRDATA 0x%08h",
                  label,
                  addr,
                  clk_cycles,
                  exp_err,
                  exp_rdata,
                  err,
                  rdata
                  ));
      if (!err) void'(ref_access(1'b1, addr, rdata, 4'hF, unused, 1'b1));
    end
  endtask

  // --------------------------------------------------------------------------
  // core_reset_sweep
  // --------------------------------------------------------------------------
  // Fine points in each of the last pclk cycles before the completing edge
  localparam int unsigned FineCycles = 4;
  localparam int unsigned FinePoints = 16;
  localparam int unsigned EdgeBands = 6;

  int unsigned sweep_trials = 0;
  int unsigned sweep_bands[NumRstKinds][EdgeBands];
  int unsigned sweep_fourth_whole = 0;
  int unsigned sweep_fourth_refused = 0;
  int unsigned sweep_firsts = 0;

  function automatic logic [15:0] kind_addr(rst_kind_e kind);
    case (kind)
      KindReadId:      return RegId;
      KindReadCounter: return reg_counter(SweepCntPort, SweepCntIndex);
      default:         return setting_addr(SetAdapt);
    endcase
  endfunction

  // One trial: the access of its kind and a core reset d ps after PSEL rose,
  // or two core cycles after the access completed when measure is set. took
  // returns the time from PSEL to the completing edge. The trial starts a
  // fixed number of core cycles after the previous release, which lies on
  // the clock grid, so that an undisturbed access takes the same time in
  // every trial.
  task automatic reset_trial(rst_kind_e kind, int trial, bit measure, time d, time t0,
                             output time took);
    logic        [15:0] addr;
    bit                 write;
    logic        [31:0] exp_rdata;
    logic        [31:0] after_rdata;
    logic        [31:0] rdata;
    logic        [31:0] first_rdata;
    bit                 first_err;
    bit                 first_run;
    bit                 err;
    bit                 whole;
    bit                 refused;
    time                t_assert;
    time                due;
    int unsigned        assert_cycle;
    int                 due_edge;
    int                 seen_edge;
    int                 phase_edge;
    int                 band;
    string              where;

    addr  = kind_addr(kind);
    write = kind == KindWriteAdapt;

    wait_until_cycle(release_cycle + TrialCycles, "checks after the sweep");
    if (kind == KindReadCounter) begin
      drive_events(IncOne, SweepCntEvents, SweepCntPort, SweepCntIndex);
      settle_counters();
      if (model_count[SweepCntPort][SweepCntIndex] != 64'(SweepCntEvents)) begin
        fail("counter events of the trial were not driven as planned");
      end
    end
    exp_rdata = kind == KindReadId ? 32'h454C_4801 : model_count[SweepCntPort][SweepCntIndex][31:0];

    timed_done = 1'b0;
    first_run = 1'b0;
    first_err = 1'b0;
    first_rdata = '0;
    assert_cycle = 0;
    fork
      apb_timed(write, addr, SweepAdaptValue);
      begin
        @(posedge pclk);
        if (measure) begin
          wait (timed_done);
          t_assert = off_edges($time + 4 * clk_half);
        end else begin
          t_assert = off_edges($time + d);
        end
        if (t_assert > $time) #(t_assert - $time);
        assert_cycle = clk_cycles;
        core_reset_at(t_assert, 1 + trial % 4);
        // an access in the first pclk cycle after the core reset ends
        @(posedge rst_n);
        if (timed_done) begin
          first_run = 1'b1;
          apb_raw(write, addr, SweepAdaptValue ^ 32'h0101_0101, 4'hF, first_rdata, first_err);
        end
      end
    join
    if (!timed_done) fail("trial access did not complete");
    if (rst_fall_time != t_assert) fail("rst_n did not fall with the raw core reset");
    took = timed_complete - timed_start;
    sweep_trials++;

    // completing edge of the undisturbed access, numbered after the fall
    due = measure ? timed_complete : timed_start + t0;
    number_edges(due, due_edge, seen_edge, phase_edge);
    band = edge_band(due_edge);
    sweep_bands[kind][band]++;
    where = $sformatf(
        "%s, rst_n fell at %0d ps (cycle %0d), %0d ps after PSEL, the undisturbed completing edge %0d ps after PSEL is %s",
        RstKindNames[kind],
        rst_fall_time,
        assert_cycle,
        rst_fall_time - timed_start,
        measure ? took : t0,
        edge_name(
            due_edge
        )
    );

    // outcome by the number of the completing edge
    whole = (measure || took == t0) && !timed_err && (write || timed_rdata == exp_rdata);
    refused = refused_in_time(timed_err, timed_rdata, seen_edge, phase_edge);
    if (band == 4 && whole) sweep_fourth_whole++;
    if (band == 4 && refused) sweep_fourth_refused++;
    if (band < 4 && !whole || band == 4 && !whole && !refused || band == 5 && !refused) begin
      report_case($sformatf(
                  "%s: expected %s, seen PSLVERR %0d PRDATA 0x%08h at edge %0d, %0d ps after PSEL",
                  where,
                  band_outcome(
                      band, write ? "PSLVERR 0" : $sformatf("PSLVERR 0 PRDATA 0x%08h", exp_rdata)
                  ),
                  timed_err,
                  timed_rdata,
                  seen_edge,
                  took
                  ));
    end
    if (timed_err_early != 0) begin
      report_case($sformatf(
                  "%s: PSLVERR high with PREADY low in %0d pclk cycles", where, timed_err_early));
    end
    if (first_run) begin
      sweep_firsts++;
      if (!(first_err && first_rdata == 32'h0)) begin
        report_case($sformatf(
                    "%s: %s in the first pclk cycle after the core reset ended, expected PSLVERR 1 PRDATA 0x00000000, seen PSLVERR %0d PRDATA 0x%08h",
                    where,
                    RstKindNames[kind],
                    first_err,
                    first_rdata
                    ));
      end
    end

    // the first access after the sweep completes normally with reset data
    wait_until_cycle(release_cycle + TrialCheckCycles, "trial");
    after_rdata = kind == KindReadId ? 32'h454C_4801 :
                  kind == KindReadCounter ? 32'h0 : ref_setting[SetAdapt];
    apb_raw(1'b0, addr, 32'h0, 4'h0, rdata, err);
    if (err || rdata != after_rdata) begin
      report_case($sformatf(
                  "%s: first read of 0x%04h after the sweep, at cycle %0d, expected PSLVERR 0 PRDATA 0x%08h, seen PSLVERR %0d PRDATA 0x%08h",
                  where,
                  addr,
                  clk_cycles,
                  after_rdata,
                  err,
                  rdata
                  ));
    end else begin
      if (kind == KindReadCounter) begin
        ref_snapshot = '0;
        rd(reg_counter(SweepCntPort, SweepCntIndex, 1'b1));
      end
      if (kind != KindReadId) rd(RegId);
      check_outputs();
    end
  endtask

  task automatic test_core_reset_sweep();
    grid_ps = clock_grid();
    for (int k = 0; k < int'(NumRstKinds); k++) begin
      for (int r = 0; r < int'(EdgeBands); r++) sweep_bands[k][r] = 0;
    end
    // a first release on the grid starts the time line of the trials
    core_reset_at(off_edges($time + 3 * clk_half), 3);
    for (int k = 0; k < int'(NumRstKinds); k++) begin
      rst_kind_e kind;
      time       t0;
      time       took;
      time       cyc;
      time       fine_start;
      time       points     [$];
      kind = rst_kind_e'(k);
      cyc  = 2 * clk_half;
      reset_trial(kind, 0, 1'b1, 0, 0, t0);
      $display(
          "NOTE undisturbed %s completes %0d ps (%.2f core cycles, %.2f pclk cycles) after PSEL",
          RstKindNames[kind], t0, real'(t0) / real'(cyc), real'(t0) / real'(2 * pclk_half));

      // every core cycle of the access at two points, the last four pclk
      // cycles before PREADY at FinePoints each, and the rest of the last
      // five core cycles and one after PREADY in eighths of a core cycle
      points.delete();
      for (time c = 0; c <= t0 / cyc + 1; c++) begin
        points.push_back(c * cyc + cyc * 3 / 10);
        points.push_back(c * cyc + cyc * 8 / 10);
      end
      fine_start = t0 - time'(FineCycles) * pclk_full;
      for (int j = 0; j <= 48; j++) begin
        time d;
        d = t0 - 5 * cyc + time'(j) * cyc / 8;
        if (t0 + time'(j) * cyc / 8 >= 5 * cyc && (d <= fine_start || d >= t0)) points.push_back(d);
      end
      for (int i = 0; i < int'(FineCycles * FinePoints); i++) begin
        points.push_back(fine_start + time'(2 * i + 1) * pclk_full / time'(2 * FinePoints));
      end
      foreach (points[i]) reset_trial(kind, i + 1, 1'b0, points[i], t0, took);
    end

    $display(
        "NOTE %0d trials, %0d accesses in the first pclk cycle after a core reset, at the fourth edge %0d whole responses and %0d with PSLVERR",
        sweep_trials, sweep_firsts, sweep_fourth_whole, sweep_fourth_refused);
    for (int k = 0; k < int'(NumRstKinds); k++) begin
      $display(
          "NOTE %s: completing edge before the fall in %0d trials, edge 1 to 4 in %0d, %0d, %0d and %0d, a later edge in %0d",
          RstKindNames[k], sweep_bands[k][0], sweep_bands[k][1], sweep_bands[k][2],
          sweep_bands[k][3], sweep_bands[k][4], sweep_bands[k][5]);
      for (int r = 0; r < int'(EdgeBands); r++) begin
        if (sweep_bands[k][r] < (r >= 1 && r <= 4 ? FinePoints : 1)) begin
          fail($sformatf(
               "%0d trials of a %s in completing-edge band %0d",
               sweep_bands[k][r],
               RstKindNames[k],
               r
               ));
        end
      end
    end
    if (sweep_firsts == 0) fail("sweep missed a class of trials");
    if (case_count != 0)
      fail($sformatf(
           "%0d failed checks in %0d trials, the first: %s", case_count, sweep_trials, first_case));
  endtask

  // --------------------------------------------------------------------------
  // apb_reset_capture
  // --------------------------------------------------------------------------
  // An APB reset alone at every offset of a write. The write may be applied
  // or not, never in part, nor to another register; the next access waits
  // for the core and completes normally.
  logic        [15:0] cap_target = '0;
  logic        [31:0] cap_old = '0;
  logic        [31:0] cap_new = '0;
  bit                 cap_monitor = 1'b0;
  bit                 cap_seen_new = 1'b0;
  bit                 cap_reported = 1'b0;
  int unsigned        cap_trials = 0;
  int unsigned        cap_abandoned = 0;
  int unsigned        cap_landed = 0;
  int unsigned        cap_completed = 0;
  // Of the abandoned accesses of one target: the latest presetn offset
  // after PSEL without effect and the earliest with effect
  time                cap_last_none = 0;
  time                cap_first_applied = 0;
  bit                 cap_any_none = 1'b0;
  bit                 cap_any_applied = 1'b0;

  function automatic void note_effect(bit applied, time offset);
    if (applied) begin
      if (!cap_any_applied || offset < cap_first_applied) cap_first_applied = offset;
      cap_any_applied = 1'b1;
    end else begin
      if (!cap_any_none || offset > cap_last_none) cap_last_none = offset;
      cap_any_none = 1'b1;
    end
  endfunction

  function automatic void clear_effects();
    cap_any_none    = 1'b0;
    cap_any_applied = 1'b0;
    cap_last_none   = 0;
    cap_first_applied = 0;
  endfunction

  function automatic string effect_summary();
    return $sformatf(
        "abandoned with no effect at presetn offsets up to %s, with effect from %s",
        cap_any_none ? $sformatf(
            "%0d ps", cap_last_none
        ) : "none",
        cap_any_applied ? $sformatf(
            "%0d ps", cap_first_applied
        ) : "none"
    );
  endfunction

  function automatic logic [31:0] target_output(logic [15:0] addr);
    if (addr == RegOwn) return 32'(own.own_group) | (32'(own.own_router) << 16);
    return field_to(
        FldHintWeight, output_field(FldHintWeight)
    ) | field_to(
        FldDivert, output_field(FldDivert)
    ) | field_to(
        FldReturn, output_field(FldReturn)
    ) | field_to(
        FldWakeCost, output_field(FldWakeCost)
    );
  endfunction

  // The core output of the target holds the old value until it takes the
  // new one, in one step
  always @(posedge clk) begin
    if (cap_monitor && !cap_reported) begin
      logic [31:0] value;
      value = target_output(cap_target);
      if (value != cap_old && value != cap_new || cap_seen_new && value == cap_old) begin
        cap_reported = 1'b1;
        report_case($sformatf(
                    "write of 0x%08h to 0x%04h over 0x%08h, cut by presetn: the core output of the register shows 0x%08h at cycle %0d",
                    cap_new,
                    cap_target,
                    cap_old,
                    value,
                    clk_cycles
                    ));
      end
      if (value == cap_new) cap_seen_new = 1'b1;
    end
  end

  function automatic void writable_regs(ref logic [15:0] regs[$]);
    regs.delete();
    regs.push_back(RegOwn);
    regs.push_back(RegTblIndex);
    for (int p = 0; p < P; p++) begin
      regs.push_back(reg_port_cfg(p));
      regs.push_back(reg_port_far(p));
    end
    for (int r = 0; r < int'(NumSettings); r++) regs.push_back(setting_addr(setting_reg_e'(r)));
    regs.push_back(RegIrqEnable);
    regs.push_back(RegWdCfg);
    for (int r = 0; r < int'(MarkSets); r++) begin
      regs.push_back(reg_mark_k(r));
      regs.push_back(reg_mark_slope(r));
    end
  endfunction

  // Takes the value read from the target into the model, as a write would
  function automatic void take_value(logic [15:0] addr, logic [31:0] value);
    logic [31:0] unused;
    void'(ref_access(1'b1, addr, value, 4'hF, unused, 1'b1));
  endfunction

  // A read of the written register after an APB reset: the new value, or
  // the old one while the abandoned write may still be pending
  task automatic read_target(string what, logic [15:0] target, logic [31:0] old_value,
                             logic [31:0] new_value, time t_preset, inout bit resolved);
    logic [31:0] rdata;
    bit          err;

    apb_raw(1'b0, target, 32'h0, 4'h0, rdata, err);
    if (err || rdata != new_value && (rdata != old_value || timed_done)) begin
      report_case($sformatf(
                  "%s at cycle %0d, expected PSLVERR 0 and PRDATA 0x%08h%s, seen PSLVERR %0d PRDATA 0x%08h",
                  what,
                  clk_cycles,
                  new_value,
                  timed_done ? "" : $sformatf(
                      " or 0x%08h", old_value
                  ),
                  err,
                  rdata
                  ));
    end
    if (!err) begin
      take_value(target, rdata);
      resolved = 1'b1;
      if (rdata == new_value) cap_landed++;
      if (!timed_done) note_effect(rdata == new_value, t_preset - timed_start);
    end
  endtask

  task automatic capture_trial(logic [15:0] target, logic [15:0] other, int trial, bit measure,
                               time d, time t0, output time took);
    logic        [31:0] mask;
    logic        [31:0] old_value;
    logic        [31:0] new_value;
    logic        [31:0] rdata;
    logic        [15:0] regs         [$];
    bit                 err;
    bit                 resolved;
    time                t_preset;
    int unsigned        preset_cycle;
    string              where;

    mask = target == RegOwn ? MaskOwn : setting_mask(SetAdapt);
    // old and new differ in every writable bit and neither is 0
    do old_value = $urandom & mask; while (old_value == 0 || old_value == mask);
    new_value = old_value ^ mask;
    wr(target, old_value);
    cap_target   = target;
    cap_old      = old_value;
    cap_new      = new_value;
    cap_seen_new = 1'b0;
    cap_reported = 1'b0;
    cap_monitor  = 1'b1;

    align_to_grid();
    timed_done = 1'b0;
    t_preset   = 0;
    if (measure) begin
      apb_timed(1'b1, target, new_value);
    end else begin
      fork
        apb_timed(1'b1, target, new_value);
        begin
          @(posedge pclk);
          t_preset = off_edges($time + d);
          #(t_preset - $time);
          presetn_raw  = 1'b0;
          apb_abort    = 1'b1;
          apb_req      = '0;
          preset_cycle = clk_cycles;
          repeat (1 + trial % 4) @(negedge pclk);
          presetn_raw = 1'b1;
          apb_abort   = 1'b0;
        end
      join
    end
    took = timed_complete - timed_start;
    cap_trials++;
    if (measure) begin
      where = $sformatf("undisturbed write of 0x%08h to 0x%04h over 0x%08h", new_value, target,
                        old_value);
    end else begin
      where = $sformatf(
          "write of 0x%08h to 0x%04h over 0x%08h, presetn asserted at cycle %0d, %0d ps after PSEL (%.2f pclk cycles, the undisturbed write completes at %0d ps)%s",
          new_value,
          target,
          old_value,
          preset_cycle,
          t_preset - timed_start,
          real'(t_preset - timed_start) / real'(2 * pclk_half),
          t0,
          timed_done ? ", after the write completed" : ""
      );
    end
    if (timed_done && timed_err)
      report_case($sformatf("%s: the write completed with PSLVERR", where));
    if (timed_done && timed_err_early != 0)
      report_case($sformatf("%s: PSLVERR high with PREADY low", where));
    if (timed_done) cap_completed++;
    else cap_abandoned++;

    // access B in the first pclk cycle after the release, of the raw reset
    // or of the synchronized one
    if (!measure && trial % 2 == 1) @(posedge presetn);
    resolved = measure;
    if (measure) take_value(target, new_value);
    case (measure ? 3 : trial % 3)
      0: begin
        read_target({where, ": access B, a read of it"}, target, old_value, new_value, t_preset,
                    resolved);
      end
      1: soft_read(other, {where, ": access B"});
      2: begin
        logic [31:0] value;
        value = $urandom;
        apb_raw(1'b1, other, value, 4'hF, rdata, err);
        if (err)
          report_case($sformatf(
                      "%s: access B, a write to 0x%04h, completed with PSLVERR", where, other));
        else take_value(other, value);
        soft_read(other, {where, ": read after access B"});
      end
      default: ;
    endcase

    // every writable register against the model
    writable_regs(regs);
    foreach (regs[i]) begin
      if (regs[i] == target && !resolved) begin
        read_target({where, ": read back"}, target, old_value, new_value, t_preset, resolved);
      end else begin
        soft_read(regs[i], {where, ": read back"});
      end
    end
    cap_monitor = 1'b0;
    check_outputs();
  endtask

  // An APB reset alone during a low-word counter read, which waits in the
  // core for its counter. The abandoned read may take its snapshot, of its
  // own counter, or none: the next high-word read returns the high half of
  // the counter read or of the previous snapshot, never that of a counter
  // at another address (the decoys sit where cleared address bits lead).
  localparam int CapCntPorts[4] = '{int'(P) - 1, 0, 0, int'(P) - 1};
  localparam int CapCntIndex[4] = '{11, 0, 11, 0};
  localparam logic [63:0] CapCntValues[4] = '{
      64'h1111_2222_3333_4444,
      64'hDEAD_0000_BEEF_0000,
      64'hAAAA_0B0B_0C0C_0D0D,
      64'hBBBB_0F0F_0E0E_0101
  };
  localparam int CapPrevPort = 1;
  localparam int CapPrevIndex = 5;
  localparam logic [63:0] CapPrevValue = 64'h5555_6666_7777_8888;
  int unsigned cap_cnt_taken = 0;
  time         cap_cnt_min = 0;
  time         cap_cnt_max = 0;

  task automatic capture_counter_trial(int trial, bit measure, time d, time t0, output time took);
    logic        [31:0] rdata;
    logic        [31:0] prev_high;
    logic        [31:0] own_high;
    bit                 err;
    time                t_preset;
    int unsigned        preset_cycle;
    string              where;

    own_high  = CapCntValues[0][63:32];
    prev_high = CapPrevValue[63:32];
    rd(reg_counter(CapPrevPort, CapPrevIndex));
    align_to_grid();
    timed_done   = 1'b0;
    t_preset     = 0;
    preset_cycle = 0;
    if (measure) begin
      apb_timed(1'b0, reg_counter(CapCntPorts[0], CapCntIndex[0]), 32'h0);
    end else begin
      fork
        apb_timed(1'b0, reg_counter(CapCntPorts[0], CapCntIndex[0]), 32'h0);
        begin
          @(posedge pclk);
          t_preset = off_edges($time + d);
          #(t_preset - $time);
          presetn_raw  = 1'b0;
          apb_abort    = 1'b1;
          apb_req      = '0;
          preset_cycle = clk_cycles;
          repeat (1 + trial % 4) @(negedge pclk);
          presetn_raw = 1'b1;
          apb_abort   = 1'b0;
        end
      join
    end
    took = timed_complete - timed_start;
    cap_trials++;
    if (measure) begin
      where = $sformatf("undisturbed read of CNT[%0d][%0d]", CapCntPorts[0], CapCntIndex[0]);
    end else begin
      where = $sformatf(
          "read of CNT[%0d][%0d] low word (0x%04h), presetn asserted at cycle %0d, %0d ps after PSEL (%.2f pclk cycles, the undisturbed read completes at %0d ps)%s",
          CapCntPorts[0],
          CapCntIndex[0],
          reg_counter(
              CapCntPorts[0], CapCntIndex[0]
          ),
          preset_cycle,
          t_preset - timed_start,
          real'(t_preset - timed_start) / real'(2 * pclk_half),
          t0,
          timed_done ? ", after the read completed" : ""
      );
    end
    if (timed_done && timed_err_early != 0)
      report_case($sformatf("%s: PSLVERR high with PREADY low", where));
    if (timed_done) begin
      cap_completed++;
      if (cap_cnt_min == 0 || took < cap_cnt_min) cap_cnt_min = took;
      if (took > cap_cnt_max) cap_cnt_max = took;
      if (timed_err || timed_rdata != CapCntValues[0][31:0]) begin
        report_case($sformatf(
                    "%s: completed with PSLVERR %0d PRDATA 0x%08h, expected PSLVERR 0 PRDATA 0x%08h",
                    where,
                    timed_err,
                    timed_rdata,
                    CapCntValues[0][31:0]
                    ));
      end
    end else begin
      cap_abandoned++;
    end

    // access B, a high-word read in the first pclk cycle after the release
    if (!measure && trial % 2 == 1) @(posedge presetn);
    apb_raw(1'b0, reg_counter(2, 3, 1'b1), 32'h0, 4'h0, rdata, err);
    if (err || rdata != own_high && (rdata != prev_high || timed_done)) begin
      string seen_from;
      seen_from = "";
      for (int i = 1; i < 4; i++) begin
        if (rdata == CapCntValues[i][63:32]) begin
          seen_from = $sformatf(", the high half of CNT[%0d][%0d]", CapCntPorts[i], CapCntIndex[i]);
        end
      end
      report_case($sformatf(
                  "%s: access B, a high-word read at cycle %0d, expected PSLVERR 0 and PRDATA 0x%08h%s, seen PSLVERR %0d PRDATA 0x%08h%s",
                  where,
                  clk_cycles,
                  own_high,
                  timed_done ? "" : $sformatf(
                      " or 0x%08h", prev_high
                  ),
                  err,
                  rdata,
                  seen_from
                  ));
    end
    if (!err) ref_snapshot[63:32] = rdata;
    if (!err && rdata == own_high && !timed_done) cap_cnt_taken++;
    if (!err && !timed_done && !measure) note_effect(rdata == own_high, t_preset - timed_start);
    soft_read(RegOwn, {where, ": read back"});
    soft_read(setting_addr(SetAdapt), {where, ": read back"});
    check_outputs();
  endtask

  task automatic test_apb_reset_counter();
    time t0;
    time took;
    int  trial;
    for (int i = 0; i < 4; i++) preload_counter(CapCntPorts[i], CapCntIndex[i], CapCntValues[i]);
    preload_counter(CapPrevPort, CapPrevIndex, CapPrevValue);
    clear_effects();
    capture_counter_trial(0, 1'b1, 0, 0, t0);
    $display(
        "NOTE undisturbed read of CNT[%0d][%0d] completes %0d ps (%.2f pclk cycles, %.2f core cycles) after PSEL",
        CapCntPorts[0], CapCntIndex[0], t0, real'(t0) / real'(2 * pclk_half),
        real'(t0) / real'(2 * clk_half));
    // two offsets in every pclk cycle up to half as long again as the read
    trial = 1;
    for (time d = pclk_half / 2; d < t0 + t0 / 2 + 4 * pclk_half; d += pclk_half) begin
      capture_counter_trial(trial, 1'b0, d, t0, took);
      trial++;
    end
    $display(
        "NOTE counter reads completed in %0d to %0d ps, %0d abandoned reads took their snapshot, %s",
        cap_cnt_min, cap_cnt_max, cap_cnt_taken, effect_summary());
  endtask

  task automatic test_apb_reset_capture();
    logic [15:0] regs[$];
    logic [15:0] targets[2];
    grid_ps = clock_grid();
    targets[0] = setting_addr(SetAdapt);
    targets[1] = RegOwn;

    // every writable register away from its reset value
    writable_regs(regs);
    foreach (regs[i]) wr(regs[i], $urandom);
    check_outputs();

    foreach (targets[t]) begin
      time t0;
      time took;
      time step;
      int  trial;
      clear_effects();
      capture_trial(targets[t], targets[1-t], 0, 1'b1, 0, 0, t0);
      $display(
          "NOTE undisturbed write of 0x%04h completes %0d ps (%.2f pclk cycles, %.2f core cycles) after PSEL",
          targets[t], t0, real'(t0) / real'(2 * pclk_half), real'(t0) / real'(2 * clk_half));
      // four offsets in every pclk cycle of the write and two cycles after it
      step  = pclk_half / 2;
      trial = 1;
      for (time d = step / 2; d < t0 + 4 * pclk_half; d += step) begin
        capture_trial(targets[t], targets[1-t], trial, 1'b0, d, t0, took);
        trial++;
      end
      $display("NOTE write of 0x%04h %s", targets[t], effect_summary());
    end
    if (Cfg.en_counters) test_apb_reset_counter();
    foreach (regs[i]) soft_read(regs[i], "final read back");
    check_outputs();
    $display(
        "NOTE %0d trials, %0d accesses abandoned (%0d of the abandoned or completed writes seen applied by a read), %0d completed before presetn",
        cap_trials, cap_abandoned, cap_landed, cap_completed);
    if (cap_abandoned == 0 || cap_completed < 2) fail("APB resets missed a class of trials");
    if (case_count != 0)
      fail($sformatf(
           "%0d failed checks in %0d trials, the first: %s", case_count, cap_trials, first_case));
  endtask

  // --------------------------------------------------------------------------
  // core_reset_short_sweep
  // --------------------------------------------------------------------------
  // The sweep lasts a few core cycles, as on a build with few groups, so the
  // core takes requests again soon after a core reset. A write meets a short
  // core reset at every sixteenth of a core cycle from long before its PSEL
  // to its completion.
  localparam int unsigned ShortSweepMin = 3;
  localparam int unsigned ShortSweepMax = 5;
  localparam int unsigned ShortHoldMax = 4;
  // pclk cycles after the internal release in which an access may still
  // end with PSLVERR
  localparam int unsigned ReleaseWindow = 5;
  // core cycles from the fall of the longest reset to the end of its sweep
  localparam int unsigned ShortLeadCycles = ShortHoldMax + 3 + ShortSweepMax;
  localparam int unsigned FreshGap = 20;
  localparam int unsigned IdleCycles = 8;
  localparam logic [31:0] ResetAdapt = 32'h0602_0102;
  localparam logic [31:0] ShortOwnValue = 32'h0015_02A5;

  typedef enum int {
    ShortDone,
    ShortInReset,
    ShortWindow,
    ShortSweep,
    ShortAfter,
    NumShortKinds
  } short_kind_e;

  localparam string ShortKindNames[NumShortKinds] = '{
      "completed before rst_n fell",
      "PSEL high in core reset",
      "started within five pclk cycles of the release",
      "started during the sweep",
      "started after the sweep"
  };

  logic        [15:0] short_target = '0;
  logic        [31:0] short_old = '0;
  logic        [31:0] short_new = '0;
  bit                 short_armed = 1'b0;
  bit                 short_applied = 1'b0;
  bit                 short_odd = 1'b0;
  logic        [31:0] short_odd_value = '0;
  int unsigned        short_odd_cycle = 0;
  int unsigned        short_trials = 0;
  int unsigned        short_count          [NumShortKinds];
  int unsigned        short_refused        [NumShortKinds];
  int unsigned        short_bands          [    EdgeBands];
  time                idle_gap = 0;

  // After the release the register output holds its reset value, or takes
  // the new value once and keeps it
  always @(posedge clk) begin
    if (short_armed && rst_n === 1'b1 && $time > rst_rise_time) begin
      logic [31:0] value;
      value = target_output(short_target);
      if (value == short_new) begin
        short_applied = 1'b1;
      end else if ((value != short_old || short_applied) && !short_odd) begin
        short_odd       = 1'b1;
        short_odd_value = value;
        short_odd_cycle = clk_cycles;
      end
    end
  end

  // The first rising pclk edge on the clock grid from t on
  function automatic time grid_edge(time t);
    time first;
    first = pclk_phase + pclk_half;
    if (t <= first) return first;
    return first + (t - first + grid_ps - 1) / grid_ps * grid_ps;
  endfunction

  function automatic longint since(time t, time origin);
    return longint'(t) - longint'(origin);
  endfunction

  task automatic short_trial(logic [15:0] target, bit measure, longint offset, int hold, int sweep,
                             time t0, output time took);
    logic        [31:0] old_value;
    logic        [31:0] new_value;
    logic        [31:0] expected;
    logic        [31:0] rdata;
    bit                 err;
    bit                 applies;
    time                earliest;
    time                t_psel;
    time                t_assert;
    time                t_start;
    time                t_fresh;
    time                window;
    int unsigned        assert_cycle;
    int                 due_edge;
    int                 seen_edge;
    int                 phase_edge;
    int                 band;
    bit                 whole;
    bit                 refused;
    longint             fall_at;
    longint             release_at;
    longint             sweep_at;
    short_kind_e        kind;
    string              where;

    old_value = target == RegOwn ? 32'h0 : ResetAdapt;
    new_value = target == RegOwn ? ShortOwnValue : SweepAdaptValue;
    window    = time'(ReleaseWindow) * 2 * pclk_half;

    // PSEL on the clock grid, the raw core reset offset ps from it. PSEL
    // also comes IdleCycles core and pclk cycles after the previous access,
    // because a write that starts before the handshake of that access has
    // settled takes a core cycle longer than the measured one.
    earliest = $time + time'(offset < 0 ? -offset : 0) + 4 * pclk_half;
    if (earliest < last_done_time + idle_gap) earliest = last_done_time + idle_gap;
    t_psel        = grid_edge(earliest);
    t_assert      = off_edges(time'(longint'(t_psel) + offset));
    short_target  = target;
    short_old     = old_value;
    short_new     = new_value;
    short_armed   = 1'b0;
    short_applied = 1'b0;
    short_odd     = 1'b0;
    sweep_length  = sweep;
    timed_done    = 1'b0;
    assert_cycle  = 0;
    fork
      begin
        #(t_psel - pclk_half - $time);
        apb_timed(1'b1, target, new_value);
      end
      begin
        if (!measure) begin
          #(t_assert - $time);
          rst_n_raw    = 1'b0;
          assert_cycle = clk_cycles;
          ref_reset();
          ref_wr_pulses   = 0;
          ref_swap_pulses = 0;
          repeat (hold) @(negedge clk);
          wr_pulses   = 0;
          swap_pulses = 0;
          rst_n_raw   = 1'b1;
          @(posedge rst_n);
          short_armed = 1'b1;
        end
      end
    join
    if (!timed_done) fail("write of the trial did not complete");
    if (timed_start != t_psel) fail("PSEL of the trial rose off the clock grid");
    took = timed_complete - timed_start;
    if (measure) begin
      take_value(target, new_value);
      return;
    end
    if (rst_fall_time != t_assert) fail("rst_n did not fall with the raw core reset");
    while (sweep_busy[0] !== 1'b0) @(posedge clk);
    if (sweep_end_time < rst_rise_time) fail("no sweep after the core reset");
    short_trials++;

    // outcome allowed by the times of PSEL, start, reset, release and sweep
    t_start = timed_start + 2 * pclk_half;
    if (timed_complete < rst_fall_time) kind = ShortDone;
    else if (timed_start < rst_rise_time) kind = ShortInReset;
    else if (t_start <= rst_rise_time + window) kind = ShortWindow;
    else if (t_start <= sweep_end_time) kind = ShortSweep;
    else kind = ShortAfter;
    short_count[kind]++;
    if (timed_err) short_refused[kind]++;
    fall_at    = since(rst_fall_time, timed_start);
    release_at = since(rst_rise_time, timed_start);
    sweep_at   = since(sweep_end_time, timed_start);
    number_edges(timed_start + t0, due_edge, seen_edge, phase_edge);
    band = edge_band(due_edge);
    if (kind == ShortInReset) short_bands[band]++;
    // a write that met the reset while PSEL was high never takes effect,
    // whatever its response
    applies = !timed_err && kind != ShortDone && kind != ShortInReset;
    where = $sformatf(
        "write of 0x%08h to 0x%04h, sweep of %0d cycles, %s: core reset of %0d cycles at cycle %0d, rst_n fell at %0d ps, %0d ps from PSEL (%.2f core cycles), the undisturbed write completes at %0d ps from PSEL at %s, released at %0d ps, sweep ended at %0d ps, write completed at cycle %0d, %0d ps from PSEL at edge %0d",
        new_value,
        target,
        sweep,
        ShortKindNames[kind],
        hold,
        assert_cycle,
        rst_fall_time,
        fall_at,
        real'(fall_at) / real'(2 * clk_half),
        t0,
        edge_name(
            due_edge
        ),
        release_at,
        sweep_at,
        timed_complete_cycle,
        took,
        seen_edge
    );

    // response on the pins, by the completing edge while PSEL was high in
    // the reset
    whole = took == t0 && !timed_err;
    refused = refused_in_time(timed_err, timed_rdata, seen_edge, phase_edge);
    if ((kind == ShortDone || kind == ShortInReset) &&
        (band < 4 && !whole || band == 4 && !whole && !refused || band == 5 && !refused)) begin
      report_case($sformatf(
                  "%s: expected %s, seen PSLVERR %0d PRDATA 0x%08h",
                  where,
                  band_outcome(
                      band, "PSLVERR 0"
                  ),
                  timed_err,
                  timed_rdata
                  ));
    end
    if (kind == ShortAfter && timed_err) begin
      report_case($sformatf("%s: expected PSLVERR 0, seen PSLVERR 1", where));
    end
    if (timed_err && timed_rdata != 32'h0) begin
      report_case(
          $sformatf(
          "%s: expected PRDATA 0x00000000 with PSLVERR, seen PRDATA 0x%08h", where, timed_rdata));
    end
    if (timed_err_early != 0) begin
      report_case($sformatf(
                  "%s: PSLVERR high with PREADY low in %0d pclk cycles", where, timed_err_early));
    end

    // fresh read well after the sweep
    t_fresh = sweep_end_time > timed_complete ? sweep_end_time : timed_complete;
    t_fresh += time'(FreshGap) * 2 * pclk_half;
    if (t_fresh > $time) #(t_fresh - $time);
    expected = applies ? new_value : old_value;
    apb_raw(1'b0, target, 32'h0, 4'h0, rdata, err);
    if (err || rdata != expected) begin
      report_case($sformatf(
                  "%s: read at cycle %0d, expected PSLVERR 0 PRDATA 0x%08h, seen PSLVERR %0d PRDATA 0x%08h",
                  where,
                  clk_cycles,
                  expected,
                  err,
                  rdata
                  ));
    end
    if (!err) take_value(target, rdata);

    // register output after the release
    if (short_odd) begin
      report_case($sformatf(
                  "%s: register output 0x%08h at cycle %0d, expected 0x%08h%s",
                  where,
                  short_odd_value,
                  short_odd_cycle,
                  applies ? new_value : old_value,
                  applies ? $sformatf(
                      " or 0x%08h before it", old_value
                  ) : ""
                  ));
    end
    if (short_applied && !applies) begin
      report_case($sformatf(
                  "%s: expected the register output to keep 0x%08h after the release, seen 0x%08h",
                  where,
                  old_value,
                  new_value
                  ));
    end
    if (!short_applied && applies) begin
      report_case($sformatf(
                  "%s: expected the register output to take 0x%08h after the release, seen 0x%08h only",
                  where,
                  new_value,
                  old_value
                  ));
    end
    short_armed = 1'b0;
    check_outputs();
  endtask

  task automatic test_core_reset_short_sweep();
    logic [15:0] targets[2];
    time         cyc;
    grid_ps    = clock_grid();
    cyc        = 2 * clk_half;
    idle_gap   = time'(IdleCycles) * (cyc + pclk_full);
    targets[0] = setting_addr(SetAdapt);
    targets[1] = RegOwn;
    for (int k = 0; k < int'(NumShortKinds); k++) begin
      short_count[k]   = 0;
      short_refused[k] = 0;
    end
    for (int r = 0; r < int'(EdgeBands); r++) short_bands[r] = 0;

    foreach (targets[t]) begin
      time    t0;
      time    took;
      longint first;
      int     trial;
      short_trial(targets[t], 1'b1, 0, 0, ShortSweepMin, 0, t0);
      $display(
          "NOTE undisturbed write of 0x%04h completes %0d ps (%.2f core cycles, %.2f pclk cycles) after PSEL",
          targets[t], t0, real'(t0) / real'(cyc), real'(t0) / real'(2 * pclk_half));

      // from a reset whose sweep and release window end before PSEL to one
      // core cycle after the completing edge, every hold at every offset
      first = -(longint'(ShortLeadCycles) * longint'(cyc) +
                longint'(ReleaseWindow) * longint'(2 * pclk_half) + longint'(4 * pclk_half));
      trial = 1;
      for (longint d = first; d <= longint'(t0 + cyc); d += longint'(cyc / 16)) begin
        for (int hold = 1; hold <= int'(ShortHoldMax); hold++) begin
          short_trial(targets[t], 1'b0, d, hold,
                      int'(ShortSweepMin) + trial % int'(ShortSweepMax - ShortSweepMin + 1), t0,
                      took);
          trial++;
        end
      end
    end

    for (int k = 0; k < int'(NumShortKinds); k++) begin
      $display("NOTE %0d writes %s, %0d of them with PSLVERR", short_count[k], ShortKindNames[k],
               short_refused[k]);
    end
    $display(
        "NOTE %0d trials. Of the writes with PSEL high in core reset, %0d have their undisturbed completing edge before the fall, %0d, %0d, %0d and %0d at edge 1 to 4 after it, and %0d later",
        short_trials, short_bands[0], short_bands[1], short_bands[2], short_bands[3],
        short_bands[4], short_bands[5]);
    if (short_count[ShortDone] == 0 || short_count[ShortInReset] == 0 ||
        short_count[ShortWindow] == 0 || short_count[ShortAfter] == 0) begin
      fail("sweep missed a class of trials");
    end
    for (int r = 1; r < int'(EdgeBands); r++) begin
      if (short_bands[r] == 0) fail($sformatf("no write in completing-edge band %0d", r));
    end
    if (case_count != 0)
      fail($sformatf(
           "%0d failed checks in %0d trials, the first: %s", case_count, short_trials, first_case));
  endtask

  /* verilator lint_on ZERODLY */

  `include "dv/unit/csr/tb_csr_resets.svh"

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_reset();
    ref_wr_pulses   = 0;
    ref_swap_pulses = 0;

    // both resets fall before the first clock edge
    wait (clocks_set);
    if (pclk_half < 2 || clk_half < 2 || 8 * pclk_half < 2 * clk_half) begin
      fail($sformatf("pclk of %0d ps beyond four times clk of %0d ps", 2 * pclk_half, 2 * clk_half
           ));
    end
    /* verilator lint_off ZERODLY */
    #(pclk_half / 3);
    /* verilator lint_on ZERODLY */
    presetn_raw = 1'b0;
    rst_n_raw   = 1'b0;
    repeat (4) @(negedge pclk);
    presetn_raw = 1'b1;
    rst_n_raw   = 1'b1;
    wait_ready();

    case (test_name)
      "reset_values":           test_reset_values();
      "read_write":             test_read_write();
      "errors":                 test_errors();
      "not_ready":              test_not_ready();
      "swap_wait":              test_swap_wait();
      "table_write_wait":       test_table_write_wait();
      "table_read":             test_table_read();
      "core_reset_wait":        test_core_reset_wait();
      "apb_reset":              test_apb_reset();
      "abandoned_write":        test_abandoned_write();
      "settings":               test_settings();
      "settings_reset":         test_settings_reset();
      "random":                 test_random();
      "err_regs":               test_err_regs();
      "counters":               test_counters();
      "counter_snapshot":       test_counter_snapshot();
      "counter_live":           test_counter_live();
      "counter_reset":          test_counter_reset();
      "commit_regs":            test_commit_regs();
      "mark_regs":              test_mark_regs();
      "counter_marked":         test_counter_marked();
      "core_reset_sweep":       test_core_reset_sweep();
      "apb_reset_capture":      test_apb_reset_capture();
      "core_reset_short_sweep": test_core_reset_short_sweep();
      "reset_mix":              test_reset_mix();
      default:                  fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge pclk);
    check_apb_watch();
    if (!verdict_done) begin
      verdict_done = 1'b1;
      $display("PASS %s", test_name);
    end
    $finish;
  end

endmodule
