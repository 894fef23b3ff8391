// ============================================================================
// tb_err.sv : error block unit testbench
// ============================================================================

module tb_err;

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned P = Cfg.num_ports;
  localparam int unsigned T = Cfg.tiles_per_side;
  localparam int unsigned NumWatched = P * NumVcs;
  localparam int unsigned NumItems = NumWatched + P;
  localparam int unsigned NumModes = 2;
  localparam int unsigned MaxShift = 8;
  localparam int unsigned MaxResidues = 1 << MaxShift;
  localparam int unsigned NumHyps = NumModes * MaxResidues;
  localparam int unsigned NumEntries = NumItems * NumHyps;
  localparam int unsigned Settle = 4;
  localparam int unsigned NumCaptured = 3;
  localparam int unsigned WdLatency = 2;

  // --------------------------------------------------------------------------
  // Clock and DUT
  // --------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  err_cfg_t                    err_cfg;
  logic        [NumCauses-1:0] clear;
  in_event_t                   events    [P];
  logic        [   NumVcs-1:0] vc_queued [P];
  logic        [   NumVcs-1:0] vc_moved  [P];
  in_scan_t                    in_scan   [P];
  sleep_e                      port_sleep[P];
  err_status_t                 status;
  logic                        irq;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  elh_err #(
      .Cfg(Cfg)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_i      (err_cfg),
      .clear_i    (clear),
      .event_i    (events),
      .vc_queued_i(vc_queued),
      .vc_moved_i (vc_moved),
      .in_scan_i  (in_scan),
      .sleep_i    (port_sleep),
      .status_o   (status),
      .irq_o      (irq)
  );

  // --------------------------------------------------------------------------
  // Test knobs and random numbers
  // --------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned cycle_limit;
  bit          checking;

  // Background stimulus
  bit          event_engine_on;
  bit          clear_engine_on;
  bit          vc_engine_on;
  bit          scan_engine_on;
  bit          sleep_engine_on;
  int unsigned event_permille      [NumCauses];
  int unsigned clear_set_permille;
  int unsigned clear_idle_permille;
  int unsigned enable_permille;
  int unsigned cfg_permille;
  int unsigned reset_permille;
  int unsigned max_limit;
  int unsigned max_shift;
  int unsigned awake_max;
  int unsigned asleep_max;
  int unsigned quiet_left;
  bit          write_pending;
  int unsigned reset_left;
  int unsigned resets_done;

  `include "dv/common/tb_random.svh"

  function automatic bit chance_permille(int unsigned permille);
    return (rand32() % 1000) < permille;
  endfunction

  function automatic int unsigned window_cycles(int unsigned limit, int unsigned shift);
    return limit << shift;
  endfunction

  task automatic fail(string reason);
    $display("FAIL %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // --------------------------------------------------------------------------
  // Reference model: cause bits 0 to 3 and their captures
  // --------------------------------------------------------------------------
  logic           [NumCauses-1:0] m_cause;
  ecc_capture_t                   m_corrected;
  ecc_capture_t                   m_uncorrected;
  route_capture_t                 m_route;
  bit                             m_known        [NumCaptured];
  bit                             m_irq;

  // The block takes its events one cycle late and its VC, scan and sleep
  // inputs two cycles late, so the model sees them through the same stages.
  // The specification fixes neither latency inside the router.
  in_event_t                      d_events       [          P];
  logic           [   NumVcs-1:0] d_queued       [          P];
  logic           [   NumVcs-1:0] d_moved        [          P];
  in_scan_t                       d_scan         [          P];
  sleep_e                         d_sleep        [          P];
  logic           [   NumVcs-1:0] d1_queued      [          P];
  logic           [   NumVcs-1:0] d1_moved       [          P];
  in_scan_t                       d1_scan        [          P];
  sleep_e                         d1_sleep       [          P];

  // Coverage of the capture rules
  int unsigned                    multi_capture  [  NumCauses];
  int unsigned                    set_clear_meet [  NumCauses];
  int unsigned                    events_seen    [  NumCauses];
  int unsigned                    irq_rises;
  int unsigned                    irq_falls;
  int unsigned                    irq_masked;

  // --------------------------------------------------------------------------
  // Reference model: watchdog
  // --------------------------------------------------------------------------
  // The phase of the free-running tick is not visible, so every phase is kept
  // as a hypothesis and dropped when the status disagrees with it. The spec's
  // window needs the first tick of a stall to arm the count without raising
  // it. Whether a tick while the port sleeps may arm it is left open, so both
  // readings are kept too (mode 1 arms on such a tick).
  int unsigned                    wd_limit;
  int unsigned                    wd_shift;
  int unsigned                    residues;
  bit                             wd_uncertain;
  bit                             h_alive        [    NumHyps];
  bit                             h_cause        [    NumHyps];
  bit                             h_valid        [    NumHyps];
  bit                             h_known        [    NumHyps];
  int unsigned                    h_port         [    NumHyps];
  logic           [   NumVcs-1:0] h_vcs          [    NumHyps];
  bit                             h_queue        [    NumHyps];
  int unsigned                    h_column       [    NumHyps];
  int unsigned                    vc_gen         [   NumItems];
  int unsigned                    e_gen          [ NumEntries];
  int unsigned                    e_count        [ NumEntries];
  bit                             e_armed        [ NumEntries];
  bit                             e_fired        [ NumEntries];
  bit                             fire_any       [   NumModes];
  int unsigned                    fire_port      [   NumModes];
  logic           [   NumVcs-1:0] fire_vcs       [   NumModes];
  bit                             queue_fired    [   NumModes];
  int unsigned                    queue_port     [   NumModes];
  int unsigned                    queue_vc       [   NumModes];
  int unsigned                    queue_column   [   NumModes];
  int unsigned                    wd_rises;
  int unsigned                    queue_captures;
  int unsigned                    shared_fires;

  task automatic wd_restart(bit zero);
    int unsigned template_hyp;
    bit          found;
    wd_limit = 32'(err_cfg.wd_limit);
    wd_shift = 32'(err_cfg.wd_shift);
    if (wd_shift > MaxShift)
      fail($sformatf("shift %0d is above the bench's %0d", wd_shift, MaxShift));
    residues = 1 << wd_shift;
    found = 1'b0;
    template_hyp = 0;
    for (int h = 0; h < NumHyps; h++) begin
      if (!found && h_alive[h]) begin
        template_hyp = h;
        found = 1'b1;
      end
    end
    if (zero || !found) begin
      h_cause[template_hyp] = 1'b0;
      h_valid[template_hyp] = 1'b0;
      h_known[template_hyp] = 1'b1;
      h_port[template_hyp]   = 0;
      h_vcs[template_hyp]    = '0;
      h_queue[template_hyp]  = 1'b0;
      h_column[template_hyp] = 0;
    end
    for (int h = 0; h < NumHyps; h++) begin
      h_alive[h] = (h % MaxResidues) < residues;
      h_cause[h] = h_cause[template_hyp];
      h_valid[h] = h_valid[template_hyp];
      h_known[h] = h_known[template_hyp];
      h_port[h]   = h_port[template_hyp];
      h_vcs[h]    = h_vcs[template_hyp];
      h_queue[h]  = h_queue[template_hyp];
      h_column[h] = h_column[template_hyp];
    end
    for (int i = 0; i < NumItems; i++) vc_gen[i]++;
  endtask

  // A scanned queue holds its count while any output port of its column is
  // not awake
  function automatic bit column_awake(int unsigned column);
    for (int p = 0; p < P; p++) begin
      if (p % T == column && d_sleep[p] != SleepAwake) return 1'b0;
    end
    return 1'b1;
  endfunction

  // One cycle of the count of item i in mode m, true when the event occurs
  function automatic bit wd_count(int unsigned i, int unsigned m, int unsigned residue, bit awake);
    int unsigned index;
    index = i * NumHyps + m * MaxResidues + residue;
    if (e_gen[index] != vc_gen[i]) begin
      e_gen[index]   = vc_gen[i];
      e_count[index] = 0;
      e_armed[index] = 1'b0;
      e_fired[index] = 1'b0;
    end
    if (awake) begin
      if (!e_armed[index]) begin
        e_armed[index] = 1'b1;
      end else if (!e_fired[index]) begin
        e_count[index]++;
        if (wd_limit != 0 && e_count[index] == wd_limit) begin
          e_fired[index] = 1'b1;
          return 1'b1;
        end
      end
    end else if (m == 1) begin
      e_armed[index] = 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wd_step();
    int unsigned residue;
    int unsigned p;
    int unsigned v;
    int unsigned i;
    bit          awake;
    bit          queue_first;
    bit          shared;

    residue = cycle & (residues - 1);
    for (int m = 0; m < NumModes; m++) begin
      fire_any[m]     = 1'b0;
      fire_port[m]    = 0;
      fire_vcs[m]     = '0;
      queue_fired[m]  = 1'b0;
      queue_port[m]   = 0;
      queue_vc[m]     = 0;
      queue_column[m] = 0;
    end

    // Counts of the hypotheses that tick in this cycle
    for (int i = 0; i < NumWatched; i++) begin
      p = i / NumVcs;
      v = i % NumVcs;
      if (wd_uncertain || !d_queued[p][v] || d_moved[p][v]) begin
        vc_gen[i]++;
        continue;
      end
      awake = d_sleep[p] == SleepAwake;
      for (int m = 0; m < NumModes; m++) begin
        if (!h_alive[m*MaxResidues+residue]) continue;
        if (wd_count(i, m, residue, awake)) begin
          if (!fire_any[m]) begin
            fire_any[m]  = 1'b1;
            fire_port[m] = p;
          end
          if (fire_port[m] == p) fire_vcs[m][v] = 1'b1;
        end
      end
    end

    // Counts of the scanned input queues, cleared by a step
    for (p = 0; p < P; p++) begin
      i = NumWatched + p;
      if (wd_uncertain || !d_scan[p].waiting || d_scan[p].step) begin
        vc_gen[i]++;
        continue;
      end
      awake = column_awake(32'(d_scan[p].column));
      for (int m = 0; m < NumModes; m++) begin
        if (!h_alive[m*MaxResidues+residue]) continue;
        if (wd_count(i, m, residue, awake) && !queue_fired[m]) begin
          queue_fired[m]  = 1'b1;
          queue_port[m]   = p;
          queue_vc[m]     = 32'(d_scan[p].vc);
          queue_column[m] = 32'(d_scan[p].column);
        end
      end
    end

    // Cause bit and capture of every hypothesis. The lowest port is
    // captured, and an output VC before an input queue of the same port.
    shared = 1'b0;
    for (int m = 0; m < NumModes; m++) begin
      if (fire_any[m] && queue_fired[m] && h_alive[m*MaxResidues+residue]) shared = 1'b1;
    end
    if (shared) shared_fires++;
    for (int h = 0; h < NumHyps; h++) begin
      int unsigned m;
      m = h / MaxResidues;
      if (!h_alive[h]) continue;
      if (clear[CauseWatchdog]) begin
        h_cause[h] = 1'b0;
        h_valid[h] = 1'b0;
        h_known[h] = 1'b0;
      end else if (h % MaxResidues == residue && (fire_any[m] || queue_fired[m])) begin
        h_cause[h] = 1'b1;
        if (!h_valid[h]) begin
          queue_first = queue_fired[m] && (!fire_any[m] || queue_port[m] < fire_port[m]);
          h_valid[h]  = 1'b1;
          h_known[h]  = 1'b1;
          h_queue[h]  = queue_first;
          if (queue_first) begin
            h_port[h]   = queue_port[m];
            h_vcs[h]    = NumVcs'(1) << queue_vc[m];
            h_column[h] = queue_column[m];
          end else begin
            h_port[h]   = fire_port[m];
            h_vcs[h]    = fire_vcs[m];
            h_column[h] = 0;
          end
        end
      end
    end
  endtask

  function automatic bit wd_match(int unsigned h);
    if ($isunknown(status.watchdog) || $isunknown(status.cause[CauseWatchdog])) return 1'b0;
    if (status.cause[CauseWatchdog] != h_cause[h]) return 1'b0;
    if (status.watchdog.valid != h_valid[h]) return 1'b0;
    if (h_valid[h]) begin
      if (32'(status.watchdog.port) != h_port[h]) return 1'b0;
      if (status.watchdog.input_queue != h_queue[h]) return 1'b0;
      if (!h_vcs[h][status.watchdog.vc]) return 1'b0;
      if (32'(status.watchdog.column) != h_column[h]) return 1'b0;
    end else if (h_known[h]) begin
      if (status.watchdog.port !== '0 || status.watchdog.vc !== '0) return 1'b0;
      if (status.watchdog.input_queue !== 1'b0 || status.watchdog.column !== '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wd_check();
    int unsigned survivors;
    int unsigned last;
    if (wd_uncertain) begin
      for (int h = 0; h < NumHyps; h++) begin
        h_cause[h] = status.cause[CauseWatchdog];
        h_valid[h] = status.watchdog.valid;
        h_known[h] = status.watchdog.valid;
        h_port[h]   = 32'(status.watchdog.port);
        h_vcs[h]    = NumVcs'(1) << status.watchdog.vc;
        h_queue[h]  = status.watchdog.input_queue;
        h_column[h] = 32'(status.watchdog.column);
      end
      return;
    end
    survivors = 0;
    last = 0;
    for (int h = 0; h < NumHyps; h++) begin
      if (!h_alive[h]) continue;
      last = h;
      if (wd_match(h)) begin
        survivors++;
        if (h_valid[h]) h_vcs[h] = NumVcs'(1) << status.watchdog.vc;
      end else begin
        h_alive[h] = 1'b0;
      end
    end
    if (survivors == 0) begin
      fail($sformatf(
           "watchdog cause %0b capture %0b queue %0b port %0d vc %0d column %0d, model cause %0b capture %0b queue %0b port %0d vcs %b column %0d (limit %0d, shift %0d)",
           status.cause[CauseWatchdog],
           status.watchdog.valid,
           status.watchdog.input_queue,
           status.watchdog.port,
           status.watchdog.vc,
           status.watchdog.column,
           h_cause[last],
           h_valid[last],
           h_queue[last],
           h_port[last],
           h_vcs[last],
           h_column[last],
           wd_limit,
           wd_shift
           ));
    end
  endtask

  function automatic string wd_arming();
    bit strict;
    bit lenient;
    strict  = 1'b0;
    lenient = 1'b0;
    for (int h = 0; h < NumHyps; h++) begin
      if (h_alive[h] && h < MaxResidues) strict = 1'b1;
      if (h_alive[h] && h >= MaxResidues) lenient = 1'b1;
    end
    return strict && lenient ? "not resolved" : lenient ? "seen" : "never seen";
  endfunction

  function automatic int unsigned wd_alive();
    int unsigned count;
    count = 0;
    for (int h = 0; h < NumHyps; h++) if (h_alive[h]) count++;
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Reference model: one cycle
  // --------------------------------------------------------------------------
  task automatic model_reset();
    m_cause       = '0;
    m_corrected   = '0;
    m_uncorrected = '0;
    m_route       = '0;
    for (int k = 0; k < NumCaptured; k++) m_known[k] = 1'b1;
    for (int p = 0; p < P; p++) begin
      d_events[p]  = '0;
      d_queued[p]  = '0;
      d_moved[p]   = '0;
      d_sleep[p]   = SleepAwake;
      d1_queued[p] = '0;
      d1_moved[p]  = '0;
      d1_sleep[p]  = SleepAwake;
      d_scan[p]    = '0;
      d1_scan[p]   = '0;
    end
    wd_restart(1'b1);
  endtask

  task automatic model_step();
    logic           [NumCauses-1:0] set;
    logic           [NumCauses-1:0] multi;
    ecc_capture_t                   new_corrected;
    ecc_capture_t                   new_uncorrected;
    route_capture_t                 new_route;
    in_event_t                      ev;

    if (!rst_n) begin
      model_reset();
      m_irq = 1'b0;
      return;
    end

    // irq follows the status and the enable of this cycle
    m_irq = |(status.cause & err_cfg.irq_enable);

    if (32'(err_cfg.wd_limit) != wd_limit || 32'(err_cfg.wd_shift) != wd_shift) begin
      wd_restart(1'b0);
    end

    set             = '0;
    multi           = '0;
    new_corrected   = '0;
    new_uncorrected = '0;
    new_route       = '0;
    for (int p = 0; p < P; p++) begin
      ev = d_events[p];
      if (ev.ecc_corrected) begin
        multi[CauseEccCorrected] |= set[CauseEccCorrected];
        if (!set[CauseEccCorrected]) begin
          new_corrected = '{
              valid: 1'b1,
              port: PortWidth'(p),
              bank: ev.ecc_bank,
              addr: ev.ecc_addr
          };
        end
        set[CauseEccCorrected] = 1'b1;
      end
      if (ev.ecc_uncorrected) begin
        multi[CauseEccUncorrected] |= set[CauseEccUncorrected];
        if (!set[CauseEccUncorrected]) begin
          new_uncorrected = '{
              valid: 1'b1,
              port: PortWidth'(p),
              bank: ev.ecc_bank,
              addr: ev.ecc_addr
          };
        end
        set[CauseEccUncorrected] = 1'b1;
      end
      if (ev.route_bad) begin
        multi[CauseRouteDrop] |= set[CauseRouteDrop];
        if (!set[CauseRouteDrop]) begin
          new_route = '{
              valid: 1'b1,
              level: ev.route_bad_level,
              port: PortWidth'(p),
              group: ev.bad_group,
              router: ev.bad_router,
              endpoint: ev.bad_endpoint
          };
        end
        set[CauseRouteDrop] = 1'b1;
      end
      if (ev.drop_malformed || ev.drop_headless || ev.drop_overlong || ev.drop_no_credit) begin
        multi[CauseIngressDrop] |= set[CauseIngressDrop];
        set[CauseIngressDrop] = 1'b1;
      end
    end

    // Coverage
    for (int k = 0; k < CauseWatchdog; k++) begin
      if (set[k]) events_seen[k]++;
      if (set[k] && clear[k]) set_clear_meet[k]++;
      if (multi[k] && !clear[k] && !m_cause[k]) multi_capture[k]++;
    end

    // A clear wins over an event of the same cycle
    for (int k = 0; k < CauseWatchdog; k++) begin
      if (clear[k]) m_cause[k] = 1'b0;
      else if (set[k]) m_cause[k] = 1'b1;
    end
    if (clear[CauseEccCorrected]) begin
      m_corrected.valid = 1'b0;
      m_known[0] = 1'b0;
    end else if (set[CauseEccCorrected] && !m_corrected.valid) begin
      m_corrected = new_corrected;
    end
    if (clear[CauseEccUncorrected]) begin
      m_uncorrected.valid = 1'b0;
      m_known[1] = 1'b0;
    end else if (set[CauseEccUncorrected] && !m_uncorrected.valid) begin
      m_uncorrected = new_uncorrected;
    end
    if (clear[CauseRouteDrop]) begin
      m_route.valid = 1'b0;
      m_known[2] = 1'b0;
    end else if (set[CauseRouteDrop] && !m_route.valid) begin
      m_route = new_route;
    end

    wd_step();

    for (int p = 0; p < P; p++) begin
      d_events[p]  = events[p];
      d_queued[p]  = d1_queued[p];
      d_moved[p]   = d1_moved[p];
      d_scan[p]    = d1_scan[p];
      d_sleep[p]   = d1_sleep[p];
      d1_queued[p] = vc_queued[p];
      d1_moved[p]  = vc_moved[p];
      d1_scan[p]   = in_scan[p];
      d1_sleep[p]  = port_sleep[p];
    end
  endtask

  // --------------------------------------------------------------------------
  // Comparison with the model
  // --------------------------------------------------------------------------
  task automatic check_ecc(ecc_capture_t seen, ecc_capture_t want, bit known, string name);
    if (seen.valid !== want.valid) begin
      fail($sformatf("%s valid %0b, model %0b", name, seen.valid, want.valid));
    end
    if ((want.valid || known) && seen !== want) begin
      fail($sformatf(
           "%s port %0d bank %0d addr %0d, model port %0d bank %0d addr %0d",
           name,
           seen.port,
           seen.bank,
           seen.addr,
           want.port,
           want.bank,
           want.addr
           ));
    end
  endtask

  task automatic check_outputs();
    if (status.cause[CauseWatchdog-1:0] !== m_cause[CauseWatchdog-1:0]) begin
      fail($sformatf(
           "cause bits %b, model %b", status.cause[CauseWatchdog-1:0], m_cause[CauseWatchdog-1:0]));
    end
    check_ecc(status.corrected, m_corrected, m_known[0], "ECC_CAPTURE");
    check_ecc(status.uncorrected, m_uncorrected, m_known[1], "DBE_CAPTURE");
    if (status.route.valid !== m_route.valid) begin
      fail($sformatf("ROUTE_CAPT valid %0b, model %0b", status.route.valid, m_route.valid));
    end
    if ((m_route.valid || m_known[2]) && status.route !== m_route) begin
      fail($sformatf(
           "ROUTE_CAPT level %0b port %0d dest %0d.%0d.%0d, model level %0b port %0d dest %0d.%0d.%0d",
           status.route.level,
           status.route.port,
           status.route.group,
           status.route.router,
           status.route.endpoint,
           m_route.level,
           m_route.port,
           m_route.group,
           m_route.router,
           m_route.endpoint
           ));
    end
    if (irq !== m_irq) fail($sformatf("irq %0b, model %0b", irq, m_irq));
    wd_check();
  endtask

  // --------------------------------------------------------------------------
  // Background stimulus
  // --------------------------------------------------------------------------
  typedef enum int unsigned {
    VcIdle,
    VcFlow,
    VcStall,
    VcFlicker
  } vc_mode_e;

  // Behaviour of the queue under the scan pointer of a port
  typedef enum int unsigned {
    QueueEmpty,
    QueueFlow,
    QueueStall,
    QueueDiscard,
    QueueFlicker
  } queue_mode_e;

  vc_mode_e    vc_mode   [P] [NumVcs];
  int unsigned vc_left   [P] [NumVcs];
  int unsigned sleep_left[P];
  queue_mode_e scan_mode [P];
  int unsigned scan_left [P];
  int unsigned scan_index[P];

  task automatic event_engine();
    in_event_t ev;
    for (int p = 0; p < P; p++) begin
      ev                 = '0;

      // Counter-only fields and payloads without their flag must change nothing
      ev.flit_in         = chance_permille(300);
      ev.packet_in       = chance_permille(100);
      ev.nonmin          = chance_permille(50);
      ev.drop_route_miss = chance_permille(20);
      ev.drop_level      = chance_permille(20);
      ev.ecc_bank        = 2'(rand32());
      ev.ecc_addr        = 7'(rand32() % Cfg.bank_depth);
      ev.route_bad_level = 1'(rand32());
      ev.bad_group       = GroupWidth'(rand32() % Cfg.num_groups);
      ev.bad_router      = RouterWidth'(rand32() % Cfg.routers_per_group);
      ev.bad_endpoint    = EndpointWidth'(rand32() % Cfg.endpoints_per_router);

      if (event_engine_on) begin
        ev.ecc_corrected   = chance_permille(event_permille[CauseEccCorrected]);
        ev.ecc_uncorrected = chance_permille(event_permille[CauseEccUncorrected]);
        ev.route_bad       = chance_permille(event_permille[CauseRouteDrop]);
        case (rand32() % 4)
          0: ev.drop_malformed = chance_permille(event_permille[CauseIngressDrop]);
          1: ev.drop_headless = chance_permille(event_permille[CauseIngressDrop]);
          2: ev.drop_overlong = chance_permille(event_permille[CauseIngressDrop]);
          default: ev.drop_no_credit = chance_permille(event_permille[CauseIngressDrop]);
        endcase
      end
      events[p] = ev;
    end
  endtask

  task automatic clear_engine();
    clear = '0;
    if (!clear_engine_on) return;
    for (int k = 0; k < NumCauses; k++) begin
      clear[k] = chance_permille(status.cause[k] ? clear_set_permille : clear_idle_permille);
    end
  endtask

  task automatic vc_engine();
    int unsigned stall_max;
    for (int p = 0; p < P; p++) vc_moved[p] = '0;
    if (!vc_engine_on) return;
    stall_max = 2 * window_cycles(wd_limit + 1, wd_shift);
    for (int p = 0; p < P; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (quiet_left != 0) begin
          vc_queued[p][v] = 1'b0;
          vc_left[p][v]   = 0;
          continue;
        end
        if (vc_left[p][v] == 0) begin
          case (rand32() % 10)
            0, 1, 2: begin
              vc_mode[p][v] = VcIdle;
              vc_left[p][v] = 1 + rand32() % 60;
            end
            3, 4, 5: begin
              vc_mode[p][v] = VcFlow;
              vc_left[p][v] = 1 + rand32() % 400;
            end
            6, 7, 8: begin
              vc_mode[p][v] = VcStall;
              vc_left[p][v] = 1 + rand32() % stall_max;
            end
            default: begin
              vc_mode[p][v] = VcFlicker;
              vc_left[p][v] = 1 + rand32() % 400;
            end
          endcase
        end
        vc_left[p][v]--;
        case (vc_mode[p][v])
          VcIdle: begin
            vc_queued[p][v] = 1'b0;
            vc_moved[p][v]  = chance_permille(20);
          end
          VcFlow: begin
            vc_queued[p][v] = 1'b1;
            vc_moved[p][v]  = chance_permille(300);
          end
          VcStall: vc_queued[p][v] = 1'b1;
          default: vc_queued[p][v] = chance_permille(970);
        endcase
      end
    end
  endtask

  // The pointer moves to the next queue after a cycle with step set, and only
  // then, as the input port's pointer does
  task automatic scan_drive(int unsigned port, bit waiting, bit step);
    if (in_scan[port].step) begin
      scan_index[port] = (scan_index[port] + 1) % (NumVcs * T);
    end
    in_scan[port] = '{
        waiting: waiting,
        step: step,
        vc: VcWidth'(scan_index[port] / T),
        column: ColumnWidth'(scan_index[port] % T)
    };
  endtask

  task automatic scan_engine();
    int unsigned stall_max;
    if (!scan_engine_on) return;
    stall_max = 2 * window_cycles(wd_limit + 1, wd_shift);
    for (int p = 0; p < P; p++) begin
      if (quiet_left != 0) begin
        scan_drive(p, 1'b0, 1'b1);
        scan_left[p] = 0;
        continue;
      end

      // A queue reached by a step draws its behaviour
      if (in_scan[p].step || scan_left[p] == 0) begin
        case (rand32() % 10)
          0, 1, 2: begin
            scan_mode[p] = QueueEmpty;
            scan_left[p] = 1;
          end
          3, 4: begin
            scan_mode[p] = QueueFlow;
            scan_left[p] = 1 + rand32() % 400;
          end
          5, 6, 7: begin
            scan_mode[p] = QueueStall;
            scan_left[p] = 1 + rand32() % stall_max;
          end
          8: begin
            scan_mode[p] = QueueDiscard;
            scan_left[p] = 1 + rand32() % 20;
          end
          default: begin
            scan_mode[p] = QueueFlicker;
            scan_left[p] = 1 + rand32() % 400;
          end
        endcase
      end

      // The head is granted when the spell ends
      scan_left[p]--;
      if (scan_left[p] == 0) begin
        scan_drive(p, 1'b0, 1'b1);
        continue;
      end
      case (scan_mode[p])
        QueueFlow: begin
          if (chance_permille(300)) begin
            scan_drive(p, 1'b0, 1'b1);
            scan_left[p] = 0;
          end else begin
            scan_drive(p, 1'b1, 1'b0);
          end
        end
        QueueStall: scan_drive(p, 1'b1, 1'b0);
        QueueDiscard: scan_drive(p, 1'b0, 1'b0);
        default: scan_drive(p, chance_permille(970), 1'b0);
      endcase
    end
  endtask

  task automatic sleep_engine();
    if (!sleep_engine_on) return;
    for (int p = 0; p < P; p++) begin
      if (sleep_left[p] != 0) begin
        sleep_left[p]--;
        continue;
      end
      case (port_sleep[p])
        SleepAwake: begin
          port_sleep[p] = SleepEntering;
          sleep_left[p] = rand32() % 30;
        end
        SleepEntering: begin
          // A withdrawn request goes straight to waking
          if (chance_permille(700)) begin
            port_sleep[p] = SleepAsleep;
            sleep_left[p] = rand32() % asleep_max;
          end else begin
            port_sleep[p] = SleepWaking;
            sleep_left[p] = rand32() % 10;
          end
        end
        SleepAsleep: begin
          port_sleep[p] = SleepWaking;
          sleep_left[p] = rand32() % 30;
        end
        default: begin
          port_sleep[p] = SleepAwake;
          sleep_left[p] = rand32() % awake_max;
        end
      endcase
    end
  endtask

  // New watchdog settings are written in the middle of a spell with every VC
  // idle, because the cycle in which a write takes effect is not specified.
  task automatic cfg_engine();
    if (chance_permille(enable_permille)) err_cfg.irq_enable = NumCauses'(rand32());
    if (quiet_left != 0) quiet_left--;
    if (write_pending && quiet_left == Settle) begin
      err_cfg.wd_limit = WdLimitWidth'(rand32() % (max_limit + 1));
      err_cfg.wd_shift = WdShiftWidth'(rand32() % (max_shift + 1));
      write_pending = 1'b0;
    end
    if (chance_permille(cfg_permille) && quiet_left == 0 && rst_n) begin
      write_pending = 1'b1;
      quiet_left = 2 * Settle + 1;
    end
  endtask

  // Core reset in mid-test, with events, clears and stalls still driven
  task automatic reset_engine();
    if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        resets_done++;
        quiet_left = Settle + 1;
      end
    end else if (chance_permille(reset_permille)) begin
      rst_n = 1'b0;
      err_cfg.irq_enable = '0;
      write_pending = 1'b0;
      reset_left = 2 + rand32() % 5;
    end
  endtask

  task automatic background_stimulus();
    reset_engine();
    cfg_engine();
    event_engine();
    clear_engine();
    vc_engine();
    scan_engine();
    sleep_engine();
  endtask

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------
  // The inputs of a cycle are final when this is called. The DUT takes them
  // at the rising edge, and the outputs are compared at the falling edge. The
  // step runs in its own process, so the model and the checks are compiled
  // once and not into every test that calls next_cycle.
  bit   step_request;
  event step_done;

  task automatic next_cycle();
    step_request = 1'b1;
    @(step_done);
  endtask

  task automatic cycle_step();
    bit irq_before;
    bit wd_before;
    bit capture_before;
    irq_before     = irq;
    wd_before      = status.cause[CauseWatchdog];
    capture_before = status.watchdog.valid;
    model_step();
    @(negedge clk);
    cycle++;
    if (cycle > cycle_limit) fail($sformatf("cycle watchdog at %0d cycles", cycle_limit));
    if (checking) check_outputs();
    checking = 1'b1;
    if (status.cause[CauseWatchdog] && !wd_before) wd_rises++;
    if (status.watchdog.valid && status.watchdog.input_queue && !capture_before) queue_captures++;
    if (irq && !irq_before) irq_rises++;
    if (!irq && irq_before) irq_falls++;
    if (!irq && |status.cause) irq_masked++;
    background_stimulus();
  endtask

  initial begin : cycle_process
    forever begin
      wait (step_request);
      step_request = 1'b0;
      cycle_step();
      ->step_done;
    end
  end

  task automatic run(int unsigned cycles);
    repeat (cycles) next_cycle();
  endtask

  // --------------------------------------------------------------------------
  // Directed watchdog steps
  // --------------------------------------------------------------------------
  task automatic all_idle();
    for (int p = 0; p < P; p++) begin
      vc_queued[p]  = '0;
      vc_moved[p]   = '0;
      in_scan[p]    = '0;
      scan_index[p] = 0;
      port_sleep[p] = SleepAwake;
    end
  endtask

  task automatic set_watchdog(int unsigned limit, int unsigned shift);
    all_idle();
    quiet_left = Settle + 1;
    run(Settle);
    err_cfg.wd_limit = WdLimitWidth'(limit);
    err_cfg.wd_shift = WdShiftWidth'(shift);
    quiet_left = Settle + 1;
    run(Settle + 1);
  endtask

  task automatic clear_watchdog();
    clear[CauseWatchdog] = 1'b1;
    next_cycle();
    next_cycle();
    if (status.cause[CauseWatchdog]) fail("cause bit 4 still set after its clear");
  endtask

  // Cause bit 4 must rise between low and high cycles after start, plus the
  // block's own latency
  task automatic await_watchdog(int unsigned start, int unsigned low, int unsigned high,
                                string what);
    while (!status.cause[CauseWatchdog]) begin
      if (cycle - start > high + WdLatency) begin
        fail($sformatf("%s: no watchdog event within %0d cycles", what, high));
      end
      next_cycle();
    end
    if (cycle - start < low) begin
      fail($sformatf("%s: watchdog event after %0d cycles, earliest %0d", what, cycle - start, low
           ));
    end
  endtask

  task automatic expect_no_watchdog(int unsigned cycles, string what);
    repeat (cycles) begin
      next_cycle();
      if (status.cause[CauseWatchdog]) fail($sformatf("%s: unexpected watchdog event", what));
    end
  endtask

  task automatic check_wd_capture(int unsigned port, logic [NumVcs-1:0] vcs, string what);
    if (!status.watchdog.valid || status.watchdog.input_queue || 32'(status.watchdog.port) != port ||
        !vcs[status.watchdog.vc] || status.watchdog.column != '0) begin
      fail($sformatf(
           "%s: WD_CAPTURE valid %0b queue %0b port %0d vc %0d column %0d, expected output VC of port %0d vcs %b",
           what,
           status.watchdog.valid,
           status.watchdog.input_queue,
           status.watchdog.port,
           status.watchdog.vc,
           status.watchdog.column,
           port,
           vcs
           ));
    end
  endtask

  task automatic check_queue_capture(int unsigned port, string what);
    if (!status.watchdog.valid || !status.watchdog.input_queue || 32'(status.watchdog.port) != port ||
        32'(status.watchdog.vc) != scan_index[port] / T ||
        32'(status.watchdog.column) != scan_index[port] % T) begin
      fail($sformatf(
           "%s: WD_CAPTURE valid %0b queue %0b port %0d vc %0d column %0d, expected queue (%0d, %0d) of port %0d",
           what,
           status.watchdog.valid,
           status.watchdog.input_queue,
           status.watchdog.port,
           status.watchdog.vc,
           status.watchdog.column,
           scan_index[port] / T,
           scan_index[port] % T,
           port
           ));
    end
  endtask

  // ==========================================================================
  // Watchdog test
  // ==========================================================================
  task automatic test_watchdog();
    int unsigned              limit;
    int unsigned              shift;
    int unsigned              period;
    int unsigned              port;
    int unsigned              vc;
    int unsigned              start;
    int unsigned              lowest;
    int unsigned              interval   [NumVcs];
    int unsigned              last_move  [NumVcs];
    int unsigned              ports      [     3];
    logic        [NumVcs-1:0] lowest_vcs;

    err_cfg.irq_enable = NumCauses'(1) << CauseWatchdog;

    // Single stalls in the time window, one event a stall, a move restarts
    for (int n = 0; n < 10; n++) begin
      limit = 1 + rand32() % 7;
      shift = n < 3 ? n : rand32() % 7;
      set_watchdog(limit, shift);
      clear_watchdog();
      port = rand32() % P;
      vc   = rand32() % NumVcs;
      run(1 + rand32() % (1 << shift));
      vc_queued[port][vc] = 1'b1;
      start = cycle;
      await_watchdog(start, window_cycles(limit, shift), window_cycles(limit + 1, shift),
                     "single stall");
      check_wd_capture(port, NumVcs'(1) << vc, "single stall");
      clear_watchdog();
      expect_no_watchdog(2 * window_cycles(limit + 1, shift), "stall after its event");
      vc_moved[port][vc] = 1'b1;
      next_cycle();
      start = cycle;
      await_watchdog(start, window_cycles(limit, shift), window_cycles(limit + 1, shift),
                     "stall after a move");
      check_wd_capture(port, NumVcs'(1) << vc, "stall after a move");
      vc_queued[port][vc] = 1'b0;
      clear_watchdog();
    end

    // VCs that move or leave the head often enough never fire
    for (int n = 0; n < 3; n++) begin
      limit  = 2 + rand32() % 4;
      shift  = 2 + rand32() % 4;
      period = window_cycles(limit, shift);
      set_watchdog(limit, shift);
      clear_watchdog();
      for (int k = 0; k < 3; k++) ports[k] = rand32() % P;
      for (int v = 0; v < NumVcs; v++) begin
        interval[v]  = 1 + rand32() % period;
        last_move[v] = cycle;
      end
      for (int t = 0; t < 8 * period; t++) begin
        for (int k = 0; k < 3; k++) begin
          for (int v = 0; v < NumVcs; v++) begin
            vc_queued[ports[k]][v] = 1'b1;
            if (cycle - last_move[v] >= interval[v]) begin
              if (v % 2 == 0) vc_moved[ports[k]][v] = 1'b1;
              else vc_queued[ports[k]][v] = 1'b0;
            end
          end
        end
        for (int v = 0; v < NumVcs; v++) begin
          if (cycle - last_move[v] >= interval[v]) last_move[v] = cycle;
        end
        next_cycle();
        if (status.cause[CauseWatchdog]) fail("watchdog event on a VC that moves");
      end
      // the same VCs fire once they stop
      for (int k = 0; k < 3; k++) vc_queued[ports[k]] = '1;
      start = cycle;
      await_watchdog(start, 0, window_cycles(limit + 1, shift), "stop after moves");
      all_idle();
      clear_watchdog();
    end

    // Pauses: a long sleep holds the count, in each sleep state
    for (int n = 0; n < 6; n++) begin
      sleep_e pause;
      limit  = 2 + rand32() % 5;
      shift  = 1 + rand32() % 5;
      period = window_cycles(limit + 1, shift);
      pause  = n % 3 == 0 ? SleepEntering : n % 3 == 1 ? SleepAsleep : SleepWaking;
      set_watchdog(limit, shift);
      clear_watchdog();
      port = rand32() % P;
      vc = rand32() % NumVcs;

      // stall begins awake and the port pauses before the event
      vc_queued[port][vc] = 1'b1;
      run(rand32() % window_cycles(limit - 1, shift));
      port_sleep[port] = pause;
      expect_no_watchdog(3 * period, $sformatf("pause in %s", pause.name()));
      port_sleep[port] = SleepAwake;
      start = cycle;
      await_watchdog(start, 0, period, "after a pause");
      check_wd_capture(port, NumVcs'(1) << vc, "after a pause");
      vc_queued[port][vc] = 1'b0;
      clear_watchdog();

      // stall begins asleep
      port_sleep[port] = SleepAsleep;
      vc_queued[port][vc] = 1'b1;
      expect_no_watchdog(3 * period, "stall while asleep");
      port_sleep[port] = SleepWaking;
      expect_no_watchdog(3 * period, "stall while waking");
      port_sleep[port] = SleepAwake;
      start = cycle;
      await_watchdog(start, window_cycles(limit - 1, shift), period, "stall from a wake");
      vc_queued[port][vc] = 1'b0;
      clear_watchdog();

      // short awake spells between sleeps add up
      vc_queued[port][vc] = 1'b1;
      start = cycle;
      while (!status.cause[CauseWatchdog]) begin
        port_sleep[port] = (rand32() % 3 == 0) ? SleepAwake : pause;
        next_cycle();
        if (cycle - start > 20 * period) fail("short awake spells never fired");
      end
      all_idle();
      clear_watchdog();
    end

    // Several stalls from one cycle: the lowest port is captured
    for (int n = 0; n < 6; n++) begin
      limit = 1 + rand32() % 4;
      shift = rand32() % 5;
      set_watchdog(limit, shift);
      clear_watchdog();
      lowest = P;
      lowest_vcs = '0;
      for (int k = 0; k < 2 + n % 4; k++) begin
        port = rand32() % P;
        vc = rand32() % NumVcs;
        vc_queued[port][vc] = 1'b1;
        if (port < lowest) begin
          lowest = port;
          lowest_vcs = '0;
        end
        if (port == lowest) lowest_vcs[vc] = 1'b1;
      end
      if (n % 2 == 1) begin
        vc = rand32() % NumVcs;
        vc_queued[lowest][vc] = 1'b1;
        lowest_vcs[vc] = 1'b1;
      end
      start = cycle;
      await_watchdog(start, window_cycles(limit, shift), window_cycles(limit + 1, shift),
                     "simultaneous stalls");
      check_wd_capture(lowest, lowest_vcs, "simultaneous stalls");
      all_idle();
      clear_watchdog();
    end

    // A limit of 0 turns the watchdog off
    set_watchdog(0, rand32() % 4);
    clear_watchdog();
    for (int p = 0; p < P; p++) vc_queued[p] = '1;
    expect_no_watchdog(3000, "limit 0");
    all_idle();

    // A change of the limit or the shift clears every count
    for (int n = 0; n < 6; n++) begin
      int unsigned new_limit;
      int unsigned new_shift;
      limit = 3 + rand32() % 4;
      shift = 3 + rand32() % 3;
      new_limit = n % 3 == 0 ? limit + 1 : n % 3 == 1 ? limit : 2;
      new_shift = n % 3 == 1 ? shift + 1 : shift;
      set_watchdog(limit, shift);
      clear_watchdog();
      port = rand32() % P;
      vc = rand32() % NumVcs;
      vc_queued[port][vc] = 1'b1;
      run(window_cycles(limit, shift) - Settle - 2);
      wd_uncertain = 1'b1;
      err_cfg.wd_limit = WdLimitWidth'(new_limit);
      err_cfg.wd_shift = WdShiftWidth'(new_shift);
      start = cycle;
      await_watchdog(start, window_cycles(new_limit, new_shift), window_cycles(
                     new_limit + 1, new_shift) + Settle, "stall across a settings change");
      check_wd_capture(port, NumVcs'(1) << vc, "stall across a settings change");
      all_idle();
      run(Settle);
      wd_uncertain = 1'b0;
      set_watchdog(limit, shift);
      clear_watchdog();
    end

    // Enable writes leave the counts alone
    for (int n = 0; n < 3; n++) begin
      limit = 2 + rand32() % 4;
      shift = 2 + rand32() % 4;
      set_watchdog(limit, shift);
      clear_watchdog();
      port = rand32() % P;
      vc = rand32() % NumVcs;
      vc_queued[port][vc] = 1'b1;
      start = cycle;
      while (!status.cause[CauseWatchdog]) begin
        if (chance_permille(100)) err_cfg.irq_enable = NumCauses'(rand32());
        next_cycle();
        if (cycle - start > window_cycles(limit + 1, shift) + WdLatency) begin
          fail("enable writes delayed the event");
        end
      end
      if (cycle - start < window_cycles(limit, shift)) fail("enable writes advanced the event");
      all_idle();
      clear_watchdog();
    end

    // A long tick
    set_watchdog(1, MaxShift);
    clear_watchdog();
    port = rand32() % P;
    vc = rand32() % NumVcs;
    vc_queued[port][vc] = 1'b1;
    start = cycle;
    await_watchdog(start, window_cycles(1, MaxShift), window_cycles(2, MaxShift), "shift 8");
    all_idle();
    clear_watchdog();

    // Random stalls, moves and sleeps
    set_watchdog(1 + rand32() % 4, rand32() % 5);
    max_limit       = 4;
    max_shift       = 4;
    awake_max       = 600;
    asleep_max      = 300;
    clear_engine_on = 1'b1;
    vc_engine_on    = 1'b1;
    sleep_engine_on = 1'b1;
    run(30_000);
  endtask

  // ==========================================================================
  // Input-queue scan test
  // ==========================================================================
  task automatic test_scan();
    int unsigned limit;
    int unsigned shift;
    int unsigned period;
    int unsigned port;
    int unsigned other;
    int unsigned column;
    int unsigned sleeper;
    int unsigned start;
    int unsigned shared_before;
    int unsigned ports         [3];
    int unsigned interval      [3];
    int unsigned last_move     [3];

    err_cfg.irq_enable = NumCauses'(1) << CauseWatchdog;

    // A waiting queue in the time window, one event a stall, a step restarts
    for (int n = 0; n < 10; n++) begin
      limit = 1 + rand32() % 7;
      shift = n < 3 ? n : rand32() % 7;
      set_watchdog(limit, shift);
      clear_watchdog();
      port = rand32() % P;
      scan_index[port] = rand32() % (NumVcs * T);
      run(1 + rand32() % (1 << shift));
      scan_drive(port, 1'b1, 1'b0);
      start = cycle;
      await_watchdog(start, window_cycles(limit, shift), window_cycles(limit + 1, shift),
                     "waiting queue");
      check_queue_capture(port, "waiting queue");
      clear_watchdog();
      expect_no_watchdog(2 * window_cycles(limit + 1, shift), "queue after its event");
      scan_drive(port, 1'b0, 1'b1);
      next_cycle();
      scan_drive(port, 1'b1, 1'b0);
      start = cycle;
      await_watchdog(start, window_cycles(limit, shift), window_cycles(limit + 1, shift),
                     "queue after a step");
      check_queue_capture(port, "queue after a step");
      all_idle();
      clear_watchdog();
    end

    // Steps and heads to be discarded clear the count often enough
    for (int n = 0; n < 4; n++) begin
      limit  = 2 + rand32() % 4;
      shift  = 2 + rand32() % 4;
      period = window_cycles(limit, shift);
      set_watchdog(limit, shift);
      clear_watchdog();
      ports[0] = rand32() % P;
      ports[1] = (ports[0] + 1 + rand32() % (P - 1)) % P;
      ports[2] = ports[1];
      while (ports[2] == ports[0] || ports[2] == ports[1]) ports[2] = rand32() % P;
      for (int k = 0; k < 3; k++) begin
        interval[k]  = 1 + rand32() % period;
        last_move[k] = cycle;
      end
      for (int t = 0; t < 8 * period; t++) begin
        for (int k = 0; k < 3; k++) begin
          if (cycle - last_move[k] >= interval[k]) begin
            scan_drive(ports[k], 1'b0, k != 1);
            last_move[k] = cycle;
          end else begin
            scan_drive(ports[k], 1'b1, 1'b0);
          end
        end
        next_cycle();
        if (status.cause[CauseWatchdog]) fail("watchdog event on a queue that moves");
      end
      for (int k = 0; k < 3; k++) scan_drive(ports[k], 1'b1, 1'b0);
      start = cycle;
      await_watchdog(start, 0, window_cycles(limit + 1, shift), "stop after steps");
      all_idle();
      clear_watchdog();
    end

    // A pause of any output port of the queue's column holds the count
    for (int n = 0; n < 6; n++) begin
      sleep_e pause;
      limit  = 2 + rand32() % 5;
      shift  = 1 + rand32() % 5;
      period = window_cycles(limit + 1, shift);
      pause  = n % 3 == 0 ? SleepEntering : n % 3 == 1 ? SleepAsleep : SleepWaking;
      set_watchdog(limit, shift);
      clear_watchdog();
      port = rand32() % P;
      scan_index[port] = rand32() % (NumVcs * T);
      column = scan_index[port] % T;
      sleeper = col_port(T, column, rand32() % T);
      other = col_port(T, (column + 1 + rand32() % (T - 1)) % T, rand32() % T);

      // stall begins awake and the column pauses before the event
      scan_drive(port, 1'b1, 1'b0);
      run(rand32() % window_cycles(limit - 1, shift));
      port_sleep[sleeper] = pause;
      expect_no_watchdog(3 * period, $sformatf("queue while its column is in %s", pause.name()));
      port_sleep[sleeper] = SleepAwake;
      start = cycle;
      await_watchdog(start, 0, period, "queue after a pause");
      check_queue_capture(port, "queue after a pause");
      scan_drive(port, 1'b0, 1'b0);
      clear_watchdog();

      // a pause in another column changes nothing
      port_sleep[other] = pause;
      scan_drive(port, 1'b1, 1'b0);
      start = cycle;
      await_watchdog(start, window_cycles(limit, shift), window_cycles(limit + 1, shift),
                     "queue beside a paused column");
      check_queue_capture(port, "queue beside a paused column");
      port_sleep[other] = SleepAwake;
      scan_drive(port, 1'b0, 1'b0);
      clear_watchdog();

      // stall begins with its column asleep
      port_sleep[sleeper] = SleepAsleep;
      scan_drive(port, 1'b1, 1'b0);
      expect_no_watchdog(3 * period, "queue while its column sleeps");
      port_sleep[sleeper] = SleepWaking;
      expect_no_watchdog(3 * period, "queue while its column wakes");
      port_sleep[sleeper] = SleepAwake;
      start = cycle;
      await_watchdog(start, window_cycles(limit - 1, shift), period, "queue from a wake");
      check_queue_capture(port, "queue from a wake");
      all_idle();
      clear_watchdog();
    end

    // Output VC and input queue in one cycle: the lowest port, and the output
    // VC within a port
    shared_before = shared_fires;
    for (int n = 0; n < 9; n++) begin
      int unsigned vc;
      limit = 1 + rand32() % 4;
      shift = rand32() % 5;
      set_watchdog(limit, shift);
      clear_watchdog();
      port  = rand32() % P;
      other = (port + 1 + rand32() % (P - 1)) % P;
      vc    = rand32() % NumVcs;
      scan_index[port]  = rand32() % (NumVcs * T);
      scan_index[other] = rand32() % (NumVcs * T);
      case (n % 3)
        0: begin
          vc_queued[port][vc] = 1'b1;
          scan_drive(port, 1'b1, 1'b0);
        end
        1: begin
          vc_queued[port][vc] = 1'b1;
          scan_drive(other, 1'b1, 1'b0);
        end
        default: begin
          vc_queued[other][vc] = 1'b1;
          scan_drive(port, 1'b1, 1'b0);
        end
      endcase
      start = cycle;
      await_watchdog(start, window_cycles(limit, shift), window_cycles(limit + 1, shift),
                     "output VC and queue");
      case (n % 3)
        0: check_wd_capture(port, NumVcs'(1) << vc, "output VC and queue of one port");
        1: begin
          if (port < other) check_wd_capture(port, NumVcs'(1) << vc, "output VC on the lower port");
          else check_queue_capture(other, "queue on the lower port");
        end
        default: begin
          if (port < other) check_queue_capture(port, "queue on the lower port");
          else check_wd_capture(other, NumVcs'(1) << vc, "output VC on the lower port");
        end
      endcase

      // both counts hold after the one event
      clear_watchdog();
      expect_no_watchdog(2 * window_cycles(limit + 1, shift),
                         "output VC and queue after the event");
      all_idle();
      clear_watchdog();
    end
    if (shared_fires - shared_before < 9) begin
      fail($sformatf("only %0d cycles with both kinds of event", shared_fires - shared_before));
    end

    // A limit of 0 turns the scan counts off too
    set_watchdog(0, rand32() % 4);
    clear_watchdog();
    for (int p = 0; p < P; p++) scan_drive(p, 1'b1, 1'b0);
    expect_no_watchdog(3000, "limit 0 with waiting queues");
    all_idle();

    // A change of the limit or the shift clears the scan counts
    for (int n = 0; n < 6; n++) begin
      int unsigned new_limit;
      int unsigned new_shift;
      limit = 3 + rand32() % 4;
      shift = 3 + rand32() % 3;
      new_limit = n % 3 == 0 ? limit + 1 : n % 3 == 1 ? limit : 2;
      new_shift = n % 3 == 1 ? shift + 1 : shift;
      set_watchdog(limit, shift);
      clear_watchdog();
      port = rand32() % P;
      scan_index[port] = rand32() % (NumVcs * T);
      scan_drive(port, 1'b1, 1'b0);
      run(window_cycles(limit, shift) - Settle - 2);
      wd_uncertain = 1'b1;
      err_cfg.wd_limit = WdLimitWidth'(new_limit);
      err_cfg.wd_shift = WdShiftWidth'(new_shift);
      start = cycle;
      await_watchdog(start, window_cycles(new_limit, new_shift), window_cycles(
                     new_limit + 1, new_shift) + Settle, "queue across a settings change");
      check_queue_capture(port, "queue across a settings change");
      all_idle();
      run(Settle);
      wd_uncertain = 1'b0;
      set_watchdog(limit, shift);
      clear_watchdog();
    end

    // Random scans with VC stalls and sleeps
    set_watchdog(1 + rand32() % 4, rand32() % 5);
    max_limit       = 4;
    max_shift       = 4;
    awake_max       = 3000;
    asleep_max      = 100;
    clear_engine_on = 1'b1;
    vc_engine_on    = 1'b1;
    scan_engine_on  = 1'b1;
    sleep_engine_on = 1'b1;
    run(40_000);
  endtask

  // --------------------------------------------------------------------------
  // Knob setup and main sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state           = 32'h2545_F491 ^ (seed * 32'h0101_0101 + 1);

    cycle               = 0;
    cycle_limit         = 400_000;
    checking            = 1'b0;
    event_engine_on     = 1'b0;
    clear_engine_on     = 1'b0;
    vc_engine_on        = 1'b0;
    scan_engine_on      = 1'b0;
    sleep_engine_on     = 1'b0;
    clear_set_permille  = 20;
    clear_idle_permille = 5;
    enable_permille     = 0;
    cfg_permille        = 0;
    reset_permille      = 0;
    max_limit           = 4;
    max_shift           = 4;
    awake_max           = 1000;
    asleep_max          = 500;
    quiet_left          = 0;
    write_pending       = 1'b0;
    reset_left          = 0;
    resets_done         = 0;
    wd_uncertain        = 1'b0;
    wd_rises            = 0;
    queue_captures      = 0;
    shared_fires        = 0;
    irq_rises           = 0;
    irq_falls           = 0;
    irq_masked          = 0;
    for (int k = 0; k < NumCauses; k++) begin
      event_permille[k] = 0;
      multi_capture[k]  = 0;
      set_clear_meet[k] = 0;
      events_seen[k]    = 0;
    end
    for (int i = 0; i < NumItems; i++) vc_gen[i] = 1;
    for (int e = 0; e < NumEntries; e++) e_gen[e] = 0;
    for (int h = 0; h < NumHyps; h++) h_alive[h] = 1'b0;
    for (int p = 0; p < P; p++) begin
      sleep_left[p] = 0;
      scan_mode[p]  = QueueEmpty;
      scan_left[p]  = 0;
      for (int v = 0; v < NumVcs; v++) begin
        vc_mode[p][v] = VcIdle;
        vc_left[p][v] = 0;
      end
    end

    err_cfg            = ErrCfgReset;
    err_cfg.wd_limit   = 8'd2;
    err_cfg.wd_shift   = 5'd3;
    err_cfg.irq_enable = '0;
    clear              = '0;
    all_idle();
    event_engine();
    rst_n = 1'b0;
    wd_limit = 32'(err_cfg.wd_limit);
    wd_shift = 32'(err_cfg.wd_shift);
    residues = 1 << wd_shift;
    model_reset();
    m_irq = 1'b0;

    // Reset with noise on every input
    repeat (4) begin
      event_permille[CauseEccCorrected] = 500;
      event_engine_on = 1'b1;
      next_cycle();
      for (int p = 0; p < P; p++) begin
        vc_queued[p] = NumVcs'(rand32());
        in_scan[p]   = in_scan_t'(rand32());
      end
      clear = NumCauses'(rand32());
    end
    event_engine_on = 1'b0;
    event_permille[CauseEccCorrected] = 0;
    all_idle();
    clear = '0;
    rst_n = 1'b1;
    run(Settle + 1);

    case (test_name)
      "watchdog": begin
        cycle_limit = 400_000;
        test_watchdog();
        if (wd_rises < 60) fail($sformatf("only %0d watchdog events", wd_rises));
      end
      "scan": begin
        cycle_limit = 400_000;
        test_scan();
        if (wd_rises < 80 || queue_captures < 60) begin
          fail($sformatf("only %0d watchdog events, %0d of queues", wd_rises, queue_captures));
        end
      end
      "captures": begin
        cycle_limit = 200_000;
        event_engine_on = 1'b1;
        clear_engine_on = 1'b1;
        enable_permille = 5;
        clear_set_permille = 30;
        clear_idle_permille = 10;
        for (int phase = 0; phase < 16; phase++) begin
          for (int k = 0; k < CauseWatchdog; k++) begin
            event_permille[k] = phase % 2 == 0 ? 150 : rand32() % 10;
          end
          run(4000);
        end
        for (int k = 0; k < CauseWatchdog; k++) begin
          if (multi_capture[k] < 20 || set_clear_meet[k] < 20) begin
            fail($sformatf(
                 "cause %0d: %0d captures among several ports, %0d set-clear meetings",
                 k,
                 multi_capture[k],
                 set_clear_meet[k]
                 ));
          end
        end
      end
      "irq": begin
        cycle_limit = 200_000;
        event_engine_on = 1'b1;
        clear_engine_on = 1'b1;
        vc_engine_on = 1'b1;
        enable_permille = 50;
        clear_set_permille = 60;
        clear_idle_permille = 30;
        max_limit = 2;
        max_shift = 2;
        set_watchdog(1, 1);
        for (int k = 0; k < CauseWatchdog; k++) event_permille[k] = 2;
        run(60_000);
        if (irq_rises < 500 || irq_falls < 500 || irq_masked < 500) begin
          fail($sformatf(
               "irq rose %0d and fell %0d times, masked in %0d cycles",
               irq_rises,
               irq_falls,
               irq_masked
               ));
        end
        if (wd_rises < 50) fail($sformatf("only %0d watchdog events", wd_rises));
      end
      "random": begin
        cycle_limit = 200_000;
        event_engine_on = 1'b1;
        clear_engine_on = 1'b1;
        vc_engine_on = 1'b1;
        scan_engine_on = 1'b1;
        sleep_engine_on = 1'b1;
        enable_permille = 3;
        cfg_permille = 1;
        max_limit = 5;
        max_shift = 5;
        awake_max = 2000;
        asleep_max = 600;
        for (int k = 0; k < CauseWatchdog; k++) event_permille[k] = 1 + rand32() % 20;
        run(40_000);
        reset_permille = 1;
        while (resets_done == 0) next_cycle();
        reset_permille = 0;
        run(40_000);
        if (wd_rises < 50 || queue_captures < 10) begin
          fail($sformatf("only %0d watchdog events, %0d of queues", wd_rises, queue_captures));
        end
      end
      default: fail("unknown test");
    endcase

    $display("stats: %0d cycles, %0d watchdog events, %0d phases left (limit %0d, shift %0d)",
             cycle, wd_rises, wd_alive(), wd_limit, wd_shift);
    $display("stats: arming on a tick while paused %s", wd_arming());
    $display("stats: %0d input-queue captures, %0d cycles with both kinds of event",
             queue_captures, shared_fires);
    $display(
        "stats: captures among several ports %0d %0d %0d %0d, set-clear meetings %0d %0d %0d %0d",
        multi_capture[0], multi_capture[1], multi_capture[2], multi_capture[3], set_clear_meet[0],
        set_clear_meet[1], set_clear_meet[2], set_clear_meet[3]);
    $display("stats: irq rose %0d, fell %0d, masked %0d, resets %0d", irq_rises, irq_falls,
             irq_masked, resets_done);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
