// ============================================================================
// elh_csr.sv : register file, table access, counters and APB bridge
// ============================================================================

module elh_csr #(
    parameter  elh_pkg::cfg_t Cfg       = elh_pkg::CfgDefault,
    parameter  type           apb_req_t = elh_pkg::apb_req_t,
    parameter  type           apb_rsp_t = elh_pkg::apb_rsp_t,
    localparam int unsigned   P         = Cfg.num_ports
) (
    input  logic                                            pclk,
    input  logic                                            presetn,
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  apb_req_t                                        apb_req_i,
    output apb_rsp_t                                        apb_rsp_o,
    output elh_pkg::own_cfg_t                               own_o,
    output elh_pkg::port_cfg_t                              port_cfg_o    [                    P],
    output elh_pkg::adapt_cfg_t                             adapt_cfg_o,
    output logic                 [elh_pkg::CommitWidth-1:0] commit_limit_o,
    output logic                 [                   P-1:0] commit_read_o,
    input  logic                 [elh_pkg::CommitWidth-1:0] commit_count_i[                    P],
    input  logic                 [elh_pkg::CommitWidth-1:0] commit_peak_i [                    P],
    output elh_pkg::pwr_cfg_t                               pwr_cfg_o,
    output logic                                            clk_force_o,
    output elh_pkg::tbl_wr_t                                tbl_wr_o,
    output logic                                            tbl_swap_o,
    output elh_pkg::tbl_rd_req_t                            tbl_rd_req_o  [                    P],
    input  elh_pkg::tbl_rd_rsp_t                            tbl_rd_rsp_i  [                    P],
    input  logic                                            copy_busy_i   [                    P],
    input  logic                                            sweep_busy_i  [                    P],
    input  elh_pkg::cnt_inc_t                               cnt_inc_i     [                    P],
    output elh_pkg::err_cfg_t                               err_cfg_o,
    output logic                 [  elh_pkg::NumCauses-1:0] err_clear_o,
    input  elh_pkg::err_status_t                            err_status_i,
    output elh_pkg::mark_cfg_t                              mark_cfg_o    [elh_pkg::NumMarkRoles]
);

  import elh_pkg::*;

  localparam int unsigned AddrW = ApbAddrWidth;
  localparam int unsigned DataW = ApbDataWidth;
  localparam int unsigned StrbW = ApbDataWidth / 8;
  localparam int unsigned PortW = PortWidth;
  localparam int unsigned SelW = P > 1 ? $clog2(P) : 1;
  localparam int unsigned CounterW = $clog2(NumCounters);
  localparam int unsigned CommitW = CommitWidth;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [AddrW-1:0] AddrId = 16'h0000;
  localparam logic [AddrW-1:0] AddrConfig = 16'h0004;
  localparam logic [AddrW-1:0] AddrBuild = 16'h0008;
  localparam logic [AddrW-1:0] AddrOwn = 16'h0010;
  localparam logic [AddrW-1:0] AddrStatus = 16'h0014;
  localparam logic [AddrW-1:0] AddrAdapt = 16'h0030;
  localparam logic [AddrW-1:0] AddrAdaptLimit = 16'h0034;
  localparam logic [AddrW-1:0] AddrPortBase = 16'h0100;
  localparam logic [AddrW-1:0] AddrPortEnd = 16'h0300;
  localparam logic [AddrW-1:0] AddrCommitBase = 16'h0300;
  localparam logic [AddrW-1:0] AddrCommitEnd = 16'h0400;
  localparam logic [AddrW-1:0] AddrPwrIdle = 16'h0800;
  localparam logic [AddrW-1:0] AddrPwrWindow = 16'h0804;
  localparam logic [AddrW-1:0] AddrPwrShed = 16'h0808;
  localparam logic [AddrW-1:0] AddrPwrAwake = 16'h080C;
  localparam logic [AddrW-1:0] AddrPwrClock = 16'h0810;
  localparam logic [AddrW-1:0] AddrMarkBase = 16'h0C00;
  localparam logic [AddrW-1:0] AddrMarkEnd = 16'h0C18;
  localparam logic [AddrW-1:0] AddrCountBase = 16'h1000;
  localparam logic [AddrW-1:0] AddrCountEnd = 16'h3000;
  localparam int unsigned CountPortShift = 7;

  // Field positions of ADAPT and the power registers
  localparam int unsigned WeightW = $bits(AdaptCfgReset.hint_weight);
  localparam int unsigned WeightLsb = 0;
  localparam int unsigned DivertLsb = 8;
  localparam int unsigned ReturnLsb = 16;
  localparam int unsigned WakeCostLsb = 24;
  localparam int unsigned ShedBelowLsb = 0;
  localparam int unsigned RestoreAboveLsb = 16;
  localparam int unsigned AwakeMinLsb = 0;
  localparam int unsigned BankMarginLsb = 8;
  localparam int unsigned ClockForceBit = 0;
  localparam int unsigned CommitCountLsb = 0;
  localparam int unsigned CommitPeakLsb = 16;
  localparam int unsigned KminLsb = 0;
  localparam int unsigned KmaxLsb = 8;
  localparam int unsigned MarkEnableBit = 31;
  localparam int unsigned SlopeLsb = 0;
  localparam int unsigned RoleSelW = $clog2(NumMarkRoles);

  // A quarter of the row buffers of one tile column
  localparam logic [CommitW-1:0] CommitLimitReset = CommitW'(P * Cfg.row_buf_depth / 4);

  localparam logic [DataW-1:0] IdValue = 32'h454C_4801;

  typedef enum logic [2:0] {
    StIdle,
    StDecode,
    StWaitCopy,
    StWaitRead,
    StWaitCount,
    StAck
  } state_e;

  typedef enum logic [1:0] {
    OpNone,
    OpTableUpdate,
    OpTableRead,
    OpCountRead
  } op_e;

  // --------------------------------------------------------------------------
  // pclk side
  // --------------------------------------------------------------------------
  logic             bridge_req;
  logic [AddrW-1:0] bridge_addr;
  logic [DataW-1:0] bridge_wdata;
  logic [StrbW-1:0] bridge_strb;
  logic             bridge_write;
  logic             bridge_lost;
  logic             ack_q;
  logic             busy_q;
  logic             alive_q;
  logic [DataW-1:0] rdata_q;
  logic             err_q;

  elh_apb_bridge #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_bridge (
      .pclk        (pclk),
      .presetn     (presetn),
      .core_rst_ni (rst_n),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .req_o       (bridge_req),
      .addr_o      (bridge_addr),
      .wdata_o     (bridge_wdata),
      .strb_o      (bridge_strb),
      .write_o     (bridge_write),
      .lost_o      (bridge_lost),
      .core_ack_i  (ack_q),
      .core_busy_i (busy_q),
      .core_alive_i(alive_q),
      .core_rdata_i(rdata_q),
      .core_err_i  (err_q)
  );

  logic req_sync;
  logic lost_sync;

  elh_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_req (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (bridge_req),
      .q_o  (req_sync)
  );

  // Reset to 1, so the core waits for the flag as sampled after the release.
  elh_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_sync_lost (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (bridge_lost),
      .q_o  (lost_sync)
  );

  // --------------------------------------------------------------------------
  // Port busy levels
  // --------------------------------------------------------------------------
  logic any_sweep_busy;
  logic sweep_busy_q;
  logic ready_q;

  always_comb begin
    any_sweep_busy = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      any_sweep_busy |= sweep_busy_i[p];
    end
  end

  // Only the reset state crosses to pclk. The sweep is judged here at decode,
  // so an access that starts as the sweep ends is not refused on a stale
  // synchronized level. Ready stays low for the first cycle after reset,
  // before the ports report their sweep.
  //
  // alive_q rises only once the core may take a request: refill_q marks the
  // cycles from the second after the reset release on, in which the
  // synchronizers show levels sampled after the release, and alive_q then
  // waits for a cycle with req_sync low and the bridge's core-lost flag
  // cleared. The flag is cleared only while the bridge is idle and out of
  // the core reset, so a request raised on a view of the core from before
  // the reset is never captured, even when the reset and the refill end
  // within the bridge's synchronizer delay (Section 3.4).
  logic [1:0] refill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_busy_q <= 1'b1;
      refill_q     <= '0;
      alive_q      <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      sweep_busy_q <= any_sweep_busy;
      refill_q     <= {refill_q[0], 1'b1};
      if (refill_q[1] && !req_sync && !lost_sync) begin
        alive_q <= 1'b1;
      end
      ready_q <= alive_q && !sweep_busy_q && !any_sweep_busy;
    end
  end

  // --------------------------------------------------------------------------
  // Captured access
  // --------------------------------------------------------------------------
  state_e             state_q;
  logic               take_req;
  logic   [AddrW-1:0] cap_addr_q;
  logic   [DataW-1:0] cap_wdata_q;
  logic   [StrbW-1:0] cap_strb_q;
  logic               cap_write_q;

  // A request is taken only while the core is alive.
  assign take_req = state_q == StIdle && req_sync && alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_addr_q  <= '0;
      cap_wdata_q <= '0;
      cap_strb_q  <= '0;
      cap_write_q <= 1'b0;
    end else if (take_req) begin
      cap_addr_q  <= bridge_addr;
      cap_wdata_q <= bridge_wdata;
      cap_strb_q  <= bridge_strb;
      cap_write_q <= bridge_write;
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  own_cfg_t                      own_q;
  role_e                         role_q          [           P];
  logic       [  AllowWidth-1:0] allowance_q     [           P];
  logic       [  GroupWidth-1:0] far_group_q     [           P];
  adapt_cfg_t                    adapt_q;
  logic       [     CommitW-1:0] commit_limit_q;
  pwr_cfg_t                      pwr_q;
  logic                          clk_force_q;
  mark_cfg_t                     mark_q          [NumMarkRoles];
  logic       [CounterWidth-1:0] count_snapshot;
  logic                          count_done;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  logic                          port_range;
  logic       [       PortW-1:0] port_index;
  logic                          port_far;
  logic                          port_valid;
  logic       [        SelW-1:0] port_sel;
  logic                          dec_err;
  logic       [       DataW-1:0] dec_rdata;
  op_e                           dec_op;
  logic                          wr_own;
  logic                          wr_port_cfg;
  logic                          wr_port_far;
  logic                          wr_adapt;
  logic                          wr_adapt_limit;
  logic                          wr_pwr_idle;
  logic                          wr_pwr_window;
  logic                          wr_pwr_shed;
  logic                          wr_pwr_awake;
  logic                          wr_pwr_clock;
  logic                          err_hit;
  logic                          err_reg_err;
  logic       [       DataW-1:0] err_reg_rdata;
  logic                          table_hit;
  logic                          table_err;
  logic       [       DataW-1:0] table_rdata;
  logic                          table_update;
  logic                          table_read;
  logic                          copy_busy;
  logic                          copy_idle;
  logic                          active_copy;
  logic                          table_read_done;
  logic       [       DataW-1:0] table_read_data;
  logic                          count_range;
  logic       [       AddrW-1:0] count_offset;
  logic       [       PortW-1:0] count_port;
  logic       [    CounterW-1:0] count_index;
  logic                          count_exists;
  logic                          count_valid;
  logic                          commit_range;
  logic       [       PortW-1:0] commit_index;
  logic                          commit_valid;
  logic       [        SelW-1:0] commit_sel;
  logic                          mark_range;
  logic       [    RoleSelW-1:0] mark_role;
  logic                          mark_slope;
  logic                          wr_mark_k;
  logic                          wr_mark_slope;

  assign port_range  = cap_addr_q >= AddrPortBase && cap_addr_q < AddrPortEnd;
  assign port_index  = PortW'((cap_addr_q - AddrPortBase) >> 3);
  assign port_far    = cap_addr_q[2];
  assign port_valid  = 32'(port_index) < P;
  assign port_sel    = SelW'(port_index);

  assign count_range  = cap_addr_q >= AddrCountBase && cap_addr_q < AddrCountEnd;
  assign count_offset = cap_addr_q - AddrCountBase;
  assign count_port   = PortW'(count_offset >> CountPortShift);
  assign count_index  = count_offset[3+:CounterW];
  assign count_exists = 32'(count_port) < P && 32'(count_index) < NumCounters;
  assign count_valid  = Cfg.en_counters && !cap_write_q && count_exists;

  assign commit_range = cap_addr_q >= AddrCommitBase && cap_addr_q < AddrCommitEnd;
  assign commit_index = PortW'((cap_addr_q - AddrCommitBase) >> 2);
  assign commit_valid = !cap_write_q && 32'(commit_index) < P;
  assign commit_sel   = SelW'(commit_index);

  assign mark_range = cap_addr_q >= AddrMarkBase && cap_addr_q < AddrMarkEnd;
  assign mark_role  = cap_addr_q[3+:RoleSelW];
  assign mark_slope = cap_addr_q[2];

  always_comb begin
    dec_err        = 1'b0;
    dec_rdata      = '0;
    dec_op         = OpNone;
    wr_own         = 1'b0;
    wr_port_cfg    = 1'b0;
    wr_port_far    = 1'b0;
    wr_adapt       = 1'b0;
    wr_adapt_limit = 1'b0;
    wr_pwr_idle    = 1'b0;
    wr_pwr_window  = 1'b0;
    wr_pwr_shed    = 1'b0;
    wr_pwr_awake   = 1'b0;
    wr_pwr_clock   = 1'b0;
    wr_mark_k      = 1'b0;
    wr_mark_slope  = 1'b0;

    if (cap_addr_q[1:0] != 2'b00 || (cap_write_q && cap_strb_q != '1) || !ready_q) begin
      dec_err = 1'b1;
    end else if (port_range) begin
      if (!port_valid) begin
        dec_err = 1'b1;
      end else if (port_far) begin
        wr_port_far = cap_write_q;
        dec_rdata[GroupWidth-1:0] = far_group_q[port_sel];
      end else begin
        wr_port_cfg = cap_write_q;
        dec_rdata[1:0] = role_q[port_sel];
        dec_rdata[16+:AllowWidth] = allowance_q[port_sel];
      end
    end else if (mark_range) begin
      if (mark_slope) begin
        wr_mark_slope = cap_write_q;
        dec_rdata[SlopeLsb+:MarkSlopeWidth] = mark_q[mark_role].slope;
      end else begin
        wr_mark_k = cap_write_q;
        dec_rdata[KminLsb+:MarkQueueWidth] = mark_q[mark_role].kmin;
        dec_rdata[KmaxLsb+:MarkQueueWidth] = mark_q[mark_role].kmax;
        dec_rdata[MarkEnableBit] = mark_q[mark_role].enable;
      end
    end else if (commit_range) begin
      if (!commit_valid) begin
        dec_err = 1'b1;
      end else begin
        dec_rdata[CommitCountLsb+:CommitW] = commit_count_i[commit_sel];
        dec_rdata[CommitPeakLsb+:CommitW]  = commit_peak_i[commit_sel];
      end
    end else if (count_range) begin
      if (!count_valid) begin
        dec_err = 1'b1;
      end else if (cap_addr_q[2]) begin
        dec_rdata = count_snapshot[DataW+:DataW];
      end else begin
        dec_op = OpCountRead;
      end
    end else if (err_hit) begin
      dec_err   = err_reg_err;
      dec_rdata = err_reg_rdata;
    end else if (table_hit) begin
      dec_err   = table_err;
      dec_rdata = table_rdata;
      if (table_update) begin
        dec_op = OpTableUpdate;
      end else if (table_read) begin
        dec_op = OpTableRead;
      end
    end else begin
      unique case (cap_addr_q)
        AddrId: begin
          dec_err   = cap_write_q;
          dec_rdata = IdValue;
        end
        AddrConfig: begin
          dec_err          = cap_write_q;
          dec_rdata[6:0]   = 7'(Cfg.num_ports);
          dec_rdata[11:8]  = 4'(Cfg.tiles_per_side);
          dec_rdata[31:16] = 16'(Cfg.num_groups);
        end
        AddrBuild: begin
          dec_err      = cap_write_q;
          dec_rdata[0] = Cfg.en_nonminimal;
          dec_rdata[1] = Cfg.en_sleep;
          dec_rdata[2] = Cfg.en_counters;
        end
        AddrOwn: begin
          wr_own = cap_write_q;
          dec_rdata[GroupWidth-1:0] = own_q.own_group;
          dec_rdata[16+:RouterWidth] = own_q.own_router;
        end
        AddrStatus: begin
          dec_err      = cap_write_q;
          dec_rdata[0] = sweep_busy_q;
          dec_rdata[1] = copy_busy;
          dec_rdata[2] = active_copy;
        end
        AddrAdapt: begin
          wr_adapt = cap_write_q;
          dec_rdata[WeightLsb+:WeightW] = adapt_q.hint_weight;
          dec_rdata[DivertLsb+:CostWidth] = adapt_q.divert_threshold;
          dec_rdata[ReturnLsb+:CostWidth] = adapt_q.return_threshold;
          dec_rdata[WakeCostLsb+:CostWidth] = adapt_q.wake_cost;
        end
        AddrAdaptLimit: begin
          wr_adapt_limit = cap_write_q;
          dec_rdata[CommitW-1:0] = commit_limit_q;
        end
        AddrPwrIdle: begin
          wr_pwr_idle = cap_write_q;
          dec_rdata[IdleWidth-1:0] = pwr_q.idle_time;
        end
        AddrPwrWindow: begin
          wr_pwr_window = cap_write_q;
          dec_rdata[WindowWidth-1:0] = pwr_q.window;
        end
        AddrPwrShed: begin
          wr_pwr_shed = cap_write_q;
          dec_rdata[ShedBelowLsb+:WindowWidth] = pwr_q.shed_below;
          dec_rdata[RestoreAboveLsb+:WindowWidth] = pwr_q.restore_above;
        end
        AddrPwrAwake: begin
          wr_pwr_awake = cap_write_q;
          dec_rdata[AwakeMinLsb+:PortW] = pwr_q.awake_global_min;
          dec_rdata[BankMarginLsb+:MarginWidth] = pwr_q.bank_margin;
        end
        AddrPwrClock: begin
          wr_pwr_clock = cap_write_q;
          dec_rdata[ClockForceBit] = clk_force_q;
        end
        default: dec_err = 1'b1;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Access sequence
  // --------------------------------------------------------------------------
  // The request level may fall while an access waits for the copy. The access
  // then still completes, because the table write or swap must not be cut in
  // half, and the acknowledge is skipped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      busy_q  <= 1'b0;
      ack_q   <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (take_req) begin
            state_q <= StDecode;
            busy_q  <= 1'b1;
          end
        end

        StDecode: begin
          unique case (dec_op)
            OpTableUpdate: state_q <= StWaitCopy;
            OpTableRead:   state_q <= StWaitRead;
            OpCountRead:   state_q <= StWaitCount;
            default:       state_q <= StAck;
          endcase
        end

        StWaitCopy: begin
          if (copy_idle) begin
            state_q <= StAck;
          end
        end

        StWaitRead: begin
          if (table_read_done) begin
            state_q <= StAck;
          end
        end

        StWaitCount: begin
          if (count_done) begin
            state_q <= StAck;
          end
        end

        StAck: begin
          ack_q <= req_sync;
          if (!req_sync) begin
            state_q <= StIdle;
            busy_q  <= 1'b0;
            ack_q   <= 1'b0;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // Response. Data, loaded only before the acknowledge rises and cleared by
  // neither reset: the bridge may still sample it on a synchronized
  // acknowledge for two pclk edges after a core reset cleared ack_q. Each
  // load is made on a step into StAck, and ack_q rises at the earliest one
  // cycle later, from StAck, so the response is stable for at least one
  // core cycle before the acknowledge (a_response_before_ack).
  always_ff @(posedge clk) begin
    unique case (state_q)
      StDecode: begin
        rdata_q <= dec_err ? '0 : dec_rdata;
        err_q   <= dec_err;
      end
      StWaitRead: begin
        if (table_read_done) begin
          rdata_q <= table_read_data;
        end
      end
      StWaitCount: begin
        if (count_done) begin
          rdata_q <= count_snapshot[DataW-1:0];
        end
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------
  logic decode_now;

  assign decode_now = state_q == StDecode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= '0;
    end else if (decode_now && !dec_err && wr_own) begin
      own_q.own_group  <= cap_wdata_q[GroupWidth-1:0];
      own_q.own_router <= cap_wdata_q[16+:RouterWidth];
    end
  end

  for (genvar p = 0; p < P; p++) begin : g_port_reg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        role_q[p]      <= RoleUnused;
        allowance_q[p] <= '0;
        far_group_q[p] <= '0;
      end else if (decode_now && !dec_err && 32'(port_sel) == p) begin
        if (wr_port_cfg) begin
          role_q[p]      <= role_e'(cap_wdata_q[1:0]);
          allowance_q[p] <= cap_wdata_q[16+:AllowWidth];
        end
        if (wr_port_far) begin
          far_group_q[p] <= cap_wdata_q[GroupWidth-1:0];
        end
      end
    end

    assign port_cfg_o[p].role      = role_q[p];
    assign port_cfg_o[p].allowance = allowance_q[p];
    assign port_cfg_o[p].far_group = far_group_q[p];
  end

  assign own_o = own_q;

  // --------------------------------------------------------------------------
  // Adaptive and power settings
  // --------------------------------------------------------------------------
  // Both sets are stored in every build. Builds without non-minimal routing or
  // port sleep leave the outputs unread, so software sees one register map.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_q        <= AdaptCfgReset;
      commit_limit_q <= CommitLimitReset;
      pwr_q          <= PwrCfgReset;
    end else if (decode_now && !dec_err) begin
      if (wr_adapt_limit) begin
        commit_limit_q <= cap_wdata_q[CommitW-1:0];
      end
      if (wr_adapt) begin
        adapt_q.hint_weight      <= cap_wdata_q[WeightLsb+:WeightW];
        adapt_q.divert_threshold <= cap_wdata_q[DivertLsb+:CostWidth];
        adapt_q.return_threshold <= cap_wdata_q[ReturnLsb+:CostWidth];
        adapt_q.wake_cost        <= cap_wdata_q[WakeCostLsb+:CostWidth];
      end
      if (wr_pwr_idle) begin
        pwr_q.idle_time <= cap_wdata_q[IdleWidth-1:0];
      end
      if (wr_pwr_window) begin
        pwr_q.window <= cap_wdata_q[WindowWidth-1:0];
      end
      if (wr_pwr_shed) begin
        pwr_q.shed_below    <= cap_wdata_q[ShedBelowLsb+:WindowWidth];
        pwr_q.restore_above <= cap_wdata_q[RestoreAboveLsb+:WindowWidth];
      end
      if (wr_pwr_awake) begin
        pwr_q.awake_global_min <= cap_wdata_q[AwakeMinLsb+:PortW];
        pwr_q.bank_margin      <= cap_wdata_q[BankMarginLsb+:MarginWidth];
      end
    end
  end

  assign adapt_cfg_o    = adapt_q;
  assign commit_limit_o = commit_limit_q;
  assign pwr_cfg_o      = pwr_q;

  // --------------------------------------------------------------------------
  // Committed-count reads
  // --------------------------------------------------------------------------
  // The decode cycle of a COMMIT read is its sample cycle. The status network
  // restarts the peak of that port from the count returned.
  always_comb begin
    commit_read_o = '0;
    if (decode_now && !dec_err && commit_range) begin
      commit_read_o[commit_sel] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Buffer clock override
  // --------------------------------------------------------------------------
  // Kept apart from the PWR settings because it acts in every build, also
  // without port sleep, as every build gates its buffer clocks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_force_q <= 1'b0;
    end else if (decode_now && !dec_err && wr_pwr_clock) begin
      clk_force_q <= cap_wdata_q[ClockForceBit];
    end
  end

  assign clk_force_o = clk_force_q;

  // --------------------------------------------------------------------------
  // Marking settings
  // --------------------------------------------------------------------------
  // Stored and driven in every build, because every build marks.
  for (genvar r = 0; r < NumMarkRoles; r++) begin : g_mark_reg
    mark_cfg_t set_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_q <= MarkCfgReset;
      end else if (decode_now && !dec_err && 32'(mark_role) == r) begin
        if (wr_mark_k) begin
          set_q.kmin   <= cap_wdata_q[KminLsb+:MarkQueueWidth];
          set_q.kmax   <= cap_wdata_q[KmaxLsb+:MarkQueueWidth];
          set_q.enable <= cap_wdata_q[MarkEnableBit];
        end
        if (wr_mark_slope) begin
          set_q.slope <= cap_wdata_q[SlopeLsb+:MarkSlopeWidth];
        end
      end
    end

    assign mark_q[r]     = set_q;
    assign mark_cfg_o[r] = set_q;
  end

  // --------------------------------------------------------------------------
  // Error block registers
  // --------------------------------------------------------------------------
  elh_csr_err u_err (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr_i      (cap_addr_q),
      .write_i     (cap_write_q),
      .wdata_i     (cap_wdata_q),
      .commit_i    (decode_now && !dec_err),
      .hit_o       (err_hit),
      .err_o       (err_reg_err),
      .rdata_o     (err_reg_rdata),
      .err_cfg_o   (err_cfg_o),
      .err_clear_o (err_clear_o),
      .err_status_i(err_status_i)
  );

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  logic count_read;

  assign count_read = decode_now && dec_op == OpCountRead;

  if (Cfg.en_counters) begin : g_counters
    elh_cnt #(
        .Cfg(Cfg)
    ) u_cnt (
        .clk           (clk),
        .rst_n         (rst_n),
        .cnt_inc_i     (cnt_inc_i),
        .read_i        (count_read),
        .read_port_i   (SelW'(count_port)),
        .read_counter_i(count_index),
        .read_done_o   (count_done),
        .snapshot_o    (count_snapshot)
    );
  end else begin : g_no_counters
    assign count_done     = 1'b0;
    assign count_snapshot = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_counters;
    always_comb begin
      unused_counters = count_read;
      for (int unsigned p = 0; p < P; p++) unused_counters ^= ^cnt_inc_i[p];
    end
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // --------------------------------------------------------------------------
  // Route tables
  // --------------------------------------------------------------------------
  elh_csr_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .addr_i       (cap_addr_q),
      .write_i      (cap_write_q),
      .wdata_i      (cap_wdata_q),
      .decode_i     (decode_now),
      .commit_i     (decode_now && !dec_err),
      .wait_copy_i  (state_q == StWaitCopy),
      .wait_read_i  (state_q == StWaitRead),
      .hit_o        (table_hit),
      .err_o        (table_err),
      .rdata_o      (table_rdata),
      .update_o     (table_update),
      .read_o       (table_read),
      .copy_busy_o  (copy_busy),
      .copy_idle_o  (copy_idle),
      .active_copy_o(active_copy),
      .read_done_o  (table_read_done),
      .read_data_o  (table_read_data),
      .tbl_wr_o     (tbl_wr_o),
      .tbl_swap_o   (tbl_swap_o),
      .tbl_rd_req_o (tbl_rd_req_o),
      .tbl_rd_rsp_i (tbl_rd_rsp_i),
      .copy_busy_i  (copy_busy_i)
  );

  // --------------------------------------------------------------------------
  // Unused inputs
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the decoded fields of a write are stored.
  logic unused_bits;
  assign unused_bits = ^{cap_wdata_q, cap_strb_q};
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_ack_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ack_q |-> busy_q);
  a_ack_holds_response :
  assert property (@(posedge clk) disable iff (!rst_n) ack_q && $past(
      ack_q
  ) |-> $stable(
      {rdata_q, err_q}
  ));
  a_settings_need_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decode_now && !dec_err && cap_write_q) |=> $stable(
      {adapt_q, commit_limit_q, pwr_q}
  ));
  a_clk_force_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decode_now && !dec_err && wr_pwr_clock) |=> $stable(
      clk_force_q
  ));
  // Checked on the packed sets. The same check on each struct register inside
  // the generate block failed with no change to the register in Verilator
  // 5.052.
  logic [NumMarkRoles*$bits(mark_cfg_t)-1:0] mark_packed;
  always_comb begin
    for (int unsigned r = 0; r < NumMarkRoles; r++) begin
      mark_packed[r*$bits(mark_cfg_t)+:$bits(mark_cfg_t)] = mark_q[r];
    end
  end

  a_mark_needs_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decode_now && !dec_err && (wr_mark_k || wr_mark_slope)) |=> $stable(
      mark_packed
  ));
  a_commit_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(commit_read_o));
  a_commit_read_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_read_o != '0 |-> decode_now && !cap_write_q ##1 !err_q);
  a_count_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) count_done |-> state_q == StWaitCount);
  // No request is captured before alive_q, which rises only after a refilled
  // cycle with the request low (Section 3.4).
  a_capture_alive :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == StIdle && !alive_q |=> state_q == StIdle);
  a_alive_req_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      alive_q
  ) |-> $past(
      refill_q[1] && !req_sync && !lost_sync
  ));
  a_response_before_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ack_q
  ) |-> $past(
      state_q == StAck
  ) && $stable(
      {rdata_q, err_q}
  ));
  // The bridge holds its payload while the request may be seen here, also
  // across an APB reset (Section 3.4).
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_sync |-> $stable(
      {bridge_addr, bridge_wdata, bridge_strb, bridge_write}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
