// ============================================================================
// elh_err.sv : error causes, captures and stuck-VC watchdog
// ============================================================================

module elh_err #(
    parameter  elh_pkg::cfg_t Cfg = elh_pkg::CfgDefault,
    localparam int unsigned   P   = Cfg.num_ports
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  elh_pkg::err_cfg_t                             cfg_i,
    input  logic                 [elh_pkg::NumCauses-1:0] clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Counter-only events are not used here
    input  elh_pkg::in_event_t                            event_i    [P],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [   elh_pkg::NumVcs-1:0] vc_queued_i[P],
    input  logic                 [   elh_pkg::NumVcs-1:0] vc_moved_i [P],
    input  elh_pkg::in_scan_t                             in_scan_i  [P],
    input  elh_pkg::sleep_e                               sleep_i    [P],
    output elh_pkg::err_status_t                          status_o,
    output logic                                          irq_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------
  localparam int unsigned T = Cfg.tiles_per_side;
  localparam int unsigned Leaves = 1 << $clog2(P);
  localparam int unsigned Columns = 1 << ColumnWidth;
  localparam int unsigned TickW = (1 << WdShiftWidth) - 1;
  localparam int unsigned LimitW = WdLimitWidth;

  typedef struct packed {
    logic [1:0] bank;
    logic [6:0] addr;
  } ecc_where_t;

  typedef struct packed {
    logic                     level;
    logic [GroupWidth-1:0]    group;
    logic [RouterWidth-1:0]   router;
    logic [EndpointWidth-1:0] endpoint;
  } route_where_t;

  typedef struct packed {
    logic                   input_queue;
    logic [VcWidth-1:0]     vc;
    logic [ColumnWidth-1:0] column;
  } stuck_where_t;

  localparam int unsigned PayloadW = $bits(route_where_t);

  // Event of one kind with the lowest port that raised it
  typedef struct packed {
    logic                 valid;
    logic [PortWidth-1:0] port;
    logic [PayloadW-1:0]  payload;
  } pick_t;

  // Balanced tree over the ports, lowest port first. Each level is one 2:1
  // mux deep, and 64 ports cost six levels instead of a 64-long chain.
  function automatic pick_t pick_lowest(pick_t [Leaves-1:0] leaf);
    pick_t node[2*Leaves];
    node[0] = '0;
    for (int i = 0; i < Leaves; i++) begin
      node[Leaves+i] = leaf[i];
    end
    for (int k = Leaves - 1; k >= 1; k--) begin
      node[k] = node[2*k].valid ? node[2*k] : node[2*k+1];
    end
    return node[1];
  endfunction

  // --------------------------------------------------------------------------
  // Watchdog inputs
  // --------------------------------------------------------------------------
  // Queued and moved VCs come straight from the column arbiters and are
  // registered here together with the scans and the sleep state.
  logic     [      NumVcs-1:0] queued_q       [P];
  logic     [      NumVcs-1:0] moved_q        [P];
  in_scan_t                    scan_q         [P];
  logic     [           P-1:0] awake_q;
  logic     [     Columns-1:0] column_awake;
  logic     [     Columns-1:0] column_awake_q;
  logic     [      LimitW-1:0] limit_q;
  logic     [      LimitW-1:0] limit_last_q;
  logic     [WdShiftWidth-1:0] shift_q;
  logic     [WdShiftWidth-1:0] shift_last_q;
  logic     [       TickW-1:0] tick_count_q;
  logic     [       TickW-1:0] tick_mask;
  logic                        tick_q;
  logic                        restart;

  // A column is awake when every output port of it is awake
  always_comb begin
    column_awake = '1;
    for (int p = 0; p < P; p++) begin
      if (sleep_i[p] != SleepAwake) begin
        column_awake[p%T] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q       <= '{default: '0};
      moved_q        <= '{default: '0};
      scan_q         <= '{default: '0};
      awake_q        <= '0;
      column_awake_q <= '0;
    end else begin
      for (int p = 0; p < P; p++) begin
        queued_q[p] <= vc_queued_i[p];
        moved_q[p]  <= vc_moved_i[p];
        scan_q[p]   <= in_scan_i[p];
        awake_q[p]  <= sleep_i[p] == SleepAwake;
      end
      column_awake_q <= column_awake;
    end
  end

  // --------------------------------------------------------------------------
  // Tick
  // --------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < TickW; i++) begin
      tick_mask[i] = i < 32'(shift_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q      <= ErrCfgReset.wd_limit;
      limit_last_q <= ErrCfgReset.wd_limit;
      shift_q      <= ErrCfgReset.wd_shift;
      shift_last_q <= ErrCfgReset.wd_shift;
      tick_count_q <= '0;
      tick_q       <= 1'b0;
    end else begin
      limit_q      <= cfg_i.wd_limit;
      limit_last_q <= limit_q;
      shift_q      <= cfg_i.wd_shift;
      shift_last_q <= shift_q;
      tick_count_q <= tick_count_q + 1'b1;
      tick_q       <= (tick_count_q & tick_mask) == '0;
    end
  end

  // A write to WD_CFG reloads every count, because a count taken against
  // the old limit or tick could otherwise sit above the new limit.
  assign restart = limit_q != limit_last_q || shift_q != shift_last_q;

  // --------------------------------------------------------------------------
  // Per-VC counts
  // --------------------------------------------------------------------------
  // Each count runs down from the limit. The first tick of a stall only arms
  // the count, because it may fall a single cycle after the stall began, so
  // the event comes between limit and limit + 1 tick periods into the stall.
  logic [NumVcs-1:0] fire[P];

  for (genvar p = 0; p < P; p++) begin : g_port
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      logic [LimitW-1:0] ticks_left_q;
      logic              armed_q;
      logic              stalled;
      logic              step;

      assign stalled    = queued_q[p][v] && !moved_q[p][v] && !restart;
      assign step       = stalled && tick_q && awake_q[p];
      assign fire[p][v] = step && armed_q && ticks_left_q == LimitW'(1);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ticks_left_q <= '0;
          armed_q      <= 1'b0;
        end else if (!stalled) begin
          ticks_left_q <= limit_q;
          armed_q      <= 1'b0;
        end else if (step) begin
          armed_q <= 1'b1;
          if (armed_q && ticks_left_q != '0) begin
            ticks_left_q <= ticks_left_q - 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input-queue counts
  // --------------------------------------------------------------------------
  // The scan does not name the output port of the queue's head, so a count
  // holds while any output port of the queue's column is not awake. The rules
  // are those of the VC counts, and a step of the pointer clears the count.
  logic [P-1:0]             queue_stalled;
  logic [P-1:0]             queue_awake;
  logic [P-1:0]             queue_tick;
  logic [P-1:0]             queue_fire;
  logic [P-1:0]             queue_armed_q;
  logic [P-1:0][LimitW-1:0] queue_left_q;

  for (genvar p = 0; p < P; p++) begin : g_queue
    assign queue_awake[p]   = column_awake_q[scan_q[p].column];
    assign queue_stalled[p] = scan_q[p].waiting && !scan_q[p].step && !restart;
    assign queue_tick[p]    = queue_stalled[p] && tick_q && queue_awake[p];
    assign queue_fire[p]    = queue_tick[p] && queue_armed_q[p] && queue_left_q[p] == LimitW'(1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_left_q[p]  <= '0;
        queue_armed_q[p] <= 1'b0;
      end else if (!queue_stalled[p]) begin
        queue_left_q[p]  <= limit_q;
        queue_armed_q[p] <= 1'b0;
      end else if (queue_tick[p]) begin
        queue_armed_q[p] <= 1'b1;
        if (queue_armed_q[p] && queue_left_q[p] != '0) begin
          queue_left_q[p] <= queue_left_q[p] - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lowest port of each event
  // --------------------------------------------------------------------------
  // An output VC of a port is captured before its input queue, and the lowest
  // port of either kind before any higher port.
  pick_t [Leaves-1:0] corrected_leaf;
  pick_t [Leaves-1:0] uncorrected_leaf;
  pick_t [Leaves-1:0] route_leaf;
  pick_t [Leaves-1:0] watchdog_leaf;
  logic  [     P-1:0] ingress_drop;

  for (genvar p = 0; p < Leaves; p++) begin : g_leaf
    if (p < P) begin : g_used
      ecc_where_t                 ecc_where;
      route_where_t               route_where;
      stuck_where_t               stuck_where;
      logic         [VcWidth-1:0] first_vc;

      assign ecc_where = '{bank: event_i[p].ecc_bank, addr: event_i[p].ecc_addr};

      assign route_where = '{
              level: event_i[p].route_bad_level,
              group: event_i[p].bad_group,
              router: event_i[p].bad_router,
              endpoint: event_i[p].bad_endpoint
          };

      always_comb begin
        first_vc = '0;
        for (int v = NumVcs - 1; v >= 0; v--) begin
          if (fire[p][v]) begin
            first_vc = VcWidth'(v);
          end
        end
      end

      always_comb begin
        if (|fire[p]) begin
          stuck_where = '{input_queue: 1'b0, vc: first_vc, column: '0};
        end else begin
          stuck_where = '{input_queue: 1'b1, vc: scan_q[p].vc, column: scan_q[p].column};
        end
      end

      assign corrected_leaf[p] = '{
              valid: event_i[p].ecc_corrected,
              port: PortWidth'(p),
              payload: PayloadW'(ecc_where)
          };

      assign uncorrected_leaf[p] = '{
              valid: event_i[p].ecc_uncorrected,
              port: PortWidth'(p),
              payload: PayloadW'(ecc_where)
          };

      assign route_leaf[p] = '{
              valid: event_i[p].route_bad,
              port: PortWidth'(p),
              payload: route_where
          };

      assign watchdog_leaf[p] = '{
              valid: |fire[p] || queue_fire[p],
              port: PortWidth'(p),
              payload: PayloadW'(stuck_where)
          };

      assign ingress_drop[p] = event_i[p].drop_malformed || event_i[p].drop_headless ||
          event_i[p].drop_overlong || event_i[p].drop_no_credit;
    end else begin : g_pad
      assign corrected_leaf[p]   = '0;
      assign uncorrected_leaf[p] = '0;
      assign route_leaf[p]       = '0;
      assign watchdog_leaf[p]    = '0;
    end
  end

  // Registered picks
  // Causes and captures follow an input port event by two cycles.
  pick_t corrected_pick_q;
  pick_t uncorrected_pick_q;
  pick_t route_pick_q;
  pick_t watchdog_pick_q;
  logic  ingress_pick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_pick_q   <= '0;
      uncorrected_pick_q <= '0;
      route_pick_q       <= '0;
      watchdog_pick_q    <= '0;
      ingress_pick_q     <= 1'b0;
    end else begin
      corrected_pick_q   <= pick_lowest(corrected_leaf);
      uncorrected_pick_q <= pick_lowest(uncorrected_leaf);
      route_pick_q       <= pick_lowest(route_leaf);
      watchdog_pick_q    <= pick_lowest(watchdog_leaf);
      ingress_pick_q     <= |ingress_drop;
    end
  end

  // --------------------------------------------------------------------------
  // Causes and captures
  // --------------------------------------------------------------------------
  logic           [NumCauses-1:0] raised;
  logic           [NumCauses-1:0] cause_q;
  ecc_capture_t                   corrected_q;
  ecc_capture_t                   uncorrected_q;
  route_capture_t                 route_q;
  wd_capture_t                    watchdog_q;
  ecc_where_t                     corrected_where;
  ecc_where_t                     uncorrected_where;
  route_where_t                   route_where;
  stuck_where_t                   stuck_where;

  always_comb begin
    raised                      = '0;
    raised[CauseEccCorrected]   = corrected_pick_q.valid;
    raised[CauseEccUncorrected] = uncorrected_pick_q.valid;
    raised[CauseRouteDrop]      = route_pick_q.valid;
    raised[CauseIngressDrop]    = ingress_pick_q;
    raised[CauseWatchdog]       = watchdog_pick_q.valid;
  end

  assign corrected_where   = ecc_where_t'(corrected_pick_q.payload[$bits(ecc_where_t)-1:0]);
  assign uncorrected_where = ecc_where_t'(uncorrected_pick_q.payload[$bits(ecc_where_t)-1:0]);
  assign route_where       = route_where_t'(route_pick_q.payload);
  assign stuck_where       = stuck_where_t'(watchdog_pick_q.payload[$bits(stuck_where_t)-1:0]);

  // Clear wins over a new event and empties the capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q       <= '0;
      corrected_q   <= '0;
      uncorrected_q <= '0;
      route_q       <= '0;
      watchdog_q    <= '0;
    end else begin
      cause_q <= (cause_q | raised) & ~clear_i;

      if (clear_i[CauseEccCorrected]) begin
        corrected_q <= '0;
      end else if (!corrected_q.valid && corrected_pick_q.valid) begin
        corrected_q <= '{
            valid: 1'b1,
            port: corrected_pick_q.port,
            bank: corrected_where.bank,
            addr: corrected_where.addr
        };
      end

      if (clear_i[CauseEccUncorrected]) begin
        uncorrected_q <= '0;
      end else if (!uncorrected_q.valid && uncorrected_pick_q.valid) begin
        uncorrected_q <= '{
            valid: 1'b1,
            port: uncorrected_pick_q.port,
            bank: uncorrected_where.bank,
            addr: uncorrected_where.addr
        };
      end

      if (clear_i[CauseRouteDrop]) begin
        route_q <= '0;
      end else if (!route_q.valid && route_pick_q.valid) begin
        route_q <= '{
            valid: 1'b1,
            level: route_where.level,
            port: route_pick_q.port,
            group: route_where.group,
            router: route_where.router,
            endpoint: route_where.endpoint
        };
      end

      if (clear_i[CauseWatchdog]) begin
        watchdog_q <= '0;
      end else if (!watchdog_q.valid && watchdog_pick_q.valid) begin
        watchdog_q <= '{
            valid: 1'b1,
            input_queue: stuck_where.input_queue,
            port: watchdog_pick_q.port,
            vc: stuck_where.vc,
            column: stuck_where.column
        };
      end
    end
  end

  assign status_o = '{
          cause: cause_q,
          corrected: corrected_q,
          uncorrected: uncorrected_q,
          route: route_q,
          watchdog: watchdog_q
      };

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  logic irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(cause_q & cfg_i.irq_enable);
    end
  end

  assign irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (P <= (1 << PortWidth))
    else $fatal(1, "elh_err: %0d ports do not fit the capture port field", P);
  end

  a_corrected_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    corrected_q.valid && !clear_i[CauseEccCorrected] |=> $stable(
      corrected_q
  ));
  a_uncorrected_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    uncorrected_q.valid && !clear_i[CauseEccUncorrected] |=> $stable(
      uncorrected_q
  ));
  a_route_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    route_q.valid && !clear_i[CauseRouteDrop] |=> $stable(
      route_q
  ));
  a_watchdog_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    watchdog_q.valid && !clear_i[CauseWatchdog] |=> $stable(
      watchdog_q
  ));

  // Capture valid with its cause bit
  a_capture_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    corrected_q.valid == cause_q[CauseEccCorrected] &&
    uncorrected_q.valid == cause_q[CauseEccUncorrected] &&
    route_q.valid == cause_q[CauseRouteDrop] &&
    watchdog_q.valid == cause_q[CauseWatchdog]);

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_o == $past(
      |(cause_q & cfg_i.irq_enable)
  ));

  // An output VC leaves the column of its capture at 0
  a_watchdog_column :
  assert property (@(posedge clk) disable iff (!rst_n)
    watchdog_q.valid && !watchdog_q.input_queue |-> watchdog_q.column == '0);

  // Output VC before input queue within a port
  a_watchdog_output_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    !watchdog_q.valid && !clear_i[CauseWatchdog] && watchdog_pick_q.valid &&
    !stuck_where.input_queue |=> !watchdog_q.input_queue);

  a_pick_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!corrected_pick_q.valid || 32'(corrected_pick_q.port) < P) &&
    (!uncorrected_pick_q.valid || 32'(uncorrected_pick_q.port) < P) &&
    (!route_pick_q.valid || 32'(route_pick_q.port) < P) &&
    (!watchdog_pick_q.valid || 32'(watchdog_pick_q.port) < P));

  for (genvar p = 0; p < P; p++) begin : g_check
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_count_limit :
      assert property (@(posedge clk) disable iff (!rst_n)
        g_port[p].g_vc[v].ticks_left_q <= limit_last_q);
    end

    a_queue_count_limit :
    assert property (@(posedge clk) disable iff (!rst_n) queue_left_q[p] <= limit_last_q);

    a_scan_column :
    assert property (@(posedge clk) disable iff (!rst_n)
      scan_q[p].waiting |-> 32'(scan_q[p].column) < T);

    // Step or no waiting queue clears the count
    a_queue_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
      !queue_stalled[p] |=> !queue_armed_q[p] && queue_left_q[p] == $past(
        limit_q
    ));

    // A sleeping column holds the count
    a_queue_hold_asleep :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_stalled[p] && !queue_awake[p] |=> $stable(
        queue_left_q[p]
    ) && $stable(
        queue_armed_q[p]
    ));

    // One event a stall
    a_queue_event_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_fire[p] |=> queue_left_q[p] == '0 && !queue_fire[p]);
    a_queue_hold_after_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_left_q[p] == '0 && queue_stalled[p] |=> queue_left_q[p] == '0);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
