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

  always #(PclkHalf) pclk = !pclk;
  always #(ClkHalf) clk = !clk;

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
  logic        [7:0] port_table             [P] [2][3][MaxEntries];
  bit                port_active            [P];
  int                copy_left              [P];
  int                sweep_left             [P];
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
        sweep_left[p]  = SweepCycles;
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
  bit  apb_abort = 1'b0;
  time last_done_time = 0;

  initial begin
    apb_req = '0;
  end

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
      if (apb_rsp.pslverr) fail("PSLVERR without PREADY");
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
    #(PclkHalf / 3);
    presetn_raw = 1'b0;
    rst_n_raw   = 1'b0;
    repeat (4) @(negedge pclk);
    presetn_raw = 1'b1;
    rst_n_raw   = 1'b1;
    wait_ready();

    case (test_name)
      "reset_values":     test_reset_values();
      "read_write":       test_read_write();
      "errors":           test_errors();
      "not_ready":        test_not_ready();
      "swap_wait":        test_swap_wait();
      "table_write_wait": test_table_write_wait();
      "table_read":       test_table_read();
      "core_reset_wait":  test_core_reset_wait();
      "apb_reset":        test_apb_reset();
      "abandoned_write":  test_abandoned_write();
      "settings":         test_settings();
      "settings_reset":   test_settings_reset();
      "random":           test_random();
      "err_regs":         test_err_regs();
      "counters":         test_counters();
      "counter_snapshot": test_counter_snapshot();
      "counter_live":     test_counter_live();
      "counter_reset":    test_counter_reset();
      "commit_regs":      test_commit_regs();
      "mark_regs":        test_mark_regs();
      "counter_marked":   test_counter_marked();
      default:            fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge pclk);
    if (!verdict_done) begin
      verdict_done = 1'b1;
      $display("PASS %s", test_name);
    end
    $finish;
  end

endmodule
