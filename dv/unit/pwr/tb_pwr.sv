// ============================================================================
// tb_pwr.sv : power controller unit testbench
// ============================================================================

module tb_pwr;

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned P = Cfg.num_ports;
  localparam int unsigned FifoDepth = Cfg.egress_fifo_depth;
  localparam int unsigned NumGlobal = P / 2;
  localparam int unsigned FirstGlobal = P - NumGlobal;
  localparam int unsigned MinDelay = 8;

  // --------------------------------------------------------------------------
  // Clock and DUT
  // --------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  pwr_cfg_t                    pwr_cfg;
  own_cfg_t                    own;
  port_cfg_t                   port_cfg    [P];
  logic                        sweep_busy;
  sel_t                        sel         [P];
  logic                        restore_req [P];
  logic                        sent        [P];
  logic                        sent_tail   [P];
  logic                        drained     [P];
  logic                        col_busy    [P];
  logic                        sleep_ack   [P];
  logic                        sleep_req   [P];
  logic                        block       [P];
  sleep_e                      sleep_state [P];
  logic                        shed        [P];
  logic      [GlobalSlots-1:0] class_awake;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  elh_pwr #(
      .Cfg(Cfg)
  ) u_pwr (
      .clk            (clk),
      .rst_n          (rst_n),
      .pwr_cfg_i      (pwr_cfg),
      .own_i          (own),
      .port_cfg_i     (port_cfg),
      .sweep_busy_i   (sweep_busy),
      .sel_i          (sel),
      .restore_i      (restore_req),
      .sent_i         (sent),
      .sent_tail_i    (sent_tail),
      .drained_i      (drained),
      .col_busy_i     (col_busy),
      .out_sleep_ack_i(sleep_ack),
      .out_sleep_req_o(sleep_req),
      .block_o        (block),
      .sleep_o        (sleep_state),
      .shed_o         (shed),
      .class_awake_o  (class_awake)
  );

  // --------------------------------------------------------------------------
  // Test knobs
  // --------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned cycle_limit;
  int unsigned select_permille[P];
  int unsigned ready_pct;
  int unsigned grant_pct;
  int unsigned max_delay;
  int unsigned entry_max;
  int unsigned wake_max;
  bit          race_ack;
  int unsigned packets_left;

  `include "dv/common/tb_random.svh"

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "FAIL %s: %s at cycle %0d", test_name, reason, cycle);
  endtask

  // --------------------------------------------------------------------------
  // Egress and link models
  // --------------------------------------------------------------------------
  // A selected packet reaches the column buffer after a delay, is granted
  // flit by flit into a FIFO while the port is not blocked, and leaves at
  // the link's pace.
  typedef struct {
    int unsigned port;
    int unsigned flits;
    int unsigned due;
    int unsigned id;
  } packet_t;

  packet_t     upstream_q       [          $];
  int unsigned col_q            [          P]  [$];  // flits left in the packet, 1 marks a tail
  int unsigned fifo_q           [          P]  [$];
  bit          held             [          P];
  int unsigned link_timer       [          P];
  bit          ack_model        [          P];
  int unsigned selected         [          P];
  int unsigned delivered        [          P];
  int unsigned flits_queued     [          P];
  int unsigned flits_sent       [          P];
  int unsigned sel_visible      [          P];
  int unsigned sel_previous     [          P];
  bit          send_now         [          P];
  bit          send_tail_now    [          P];
  int unsigned next_id;

  // --------------------------------------------------------------------------
  // Reference model of the controller
  // --------------------------------------------------------------------------
  sel_t        m_sel_d          [          P];
  int unsigned m_inc            [          P];
  int unsigned m_pending        [          P];
  bit          m_tail_d         [          P];
  bit          m_sent_d         [          P];
  bit          m_ack_d          [          P];
  bit          m_req            [          P];
  bit          m_req_d          [          P];
  int unsigned m_idle           [          P];
  bit          m_global         [          P];
  int unsigned m_class          [          P];
  int unsigned m_shed_count;
  int unsigned m_window;
  int unsigned m_flits;
  int unsigned m_sent_global;
  int unsigned m_unshed;
  int unsigned m_next_class;
  bit          m_shed_q         [          P];
  bit          m_restore        [          P];
  bit          m_class_awake    [GlobalSlots];
  bit          m_req_next       [          P];
  bit          m_demand_d;
  bit          m_req_window;
  bit          m_req_before;
  bit          m_od_any;
  int unsigned m_od_cycle;
  bit          m_od_pending     [          P];
  int unsigned m_window_id;

  // Statistics for the directed checks
  int unsigned shed_events;
  int unsigned restore_events;
  int unsigned sleep_entries    [          P];
  int unsigned withdrawals      [          P];
  int unsigned races;
  int unsigned first_req_cycle  [          P];
  int unsigned wake_start       [          P];
  int unsigned worst_wake_start;
  int unsigned blocked_wait     [          P];
  int unsigned worst_blocked;
  int unsigned sel_next         [          P];
  bit          saturated;
  int unsigned restore_wakes;
  int unsigned od_events;
  int unsigned od_cycles        [          $];
  int unsigned blocked_windows;
  int unsigned race_blocks;
  int unsigned demand_pending;
  bit          request_window   [int unsigned];
  int unsigned window_end_id    [int unsigned];
  int unsigned shed_rises;
  int unsigned shed_rise_cycles [          $];
  int unsigned awake_rises;
  int unsigned last_awake_rise;
  int unsigned min_awake_gap;
  int unsigned prev_shed_count;
  bit          prev_class_awake [GlobalSlots];

  function automatic int unsigned class_of(int unsigned far_group, int unsigned own_group);
    int signed offset;
    offset = int'(far_group) - int'(own_group) - 1;
    offset = offset % int'(Cfg.num_groups);
    if (offset < 0) offset += int'(Cfg.num_groups);
    return int'(offset) % GlobalSlots;
  endfunction

  function automatic int unsigned global_class(int unsigned p);
    return class_of(32'(port_cfg[p].far_group), 32'(own.own_group));
  endfunction

  function automatic bit m_block(int unsigned p);
    return m_req[p] || m_req_d[p] || m_ack_d[p];
  endfunction

  function automatic sleep_e m_sleep(int unsigned p);
    if (m_req[p]) return m_ack_d[p] ? SleepAsleep : SleepEntering;
    if (m_block(p)) return SleepWaking;
    return SleepAwake;
  endfunction

  // Shed level: classes GlobalSlots - shed_count and above are shed
  function automatic bit m_class_shed(int unsigned k);
    return k + m_shed_count >= GlobalSlots;
  endfunction

  // Next state from the inputs of this cycle
  task automatic model_step();
    int unsigned inc_next         [P];
    bit          quiet_now        [P];
    bit          hit              [P];
    bit          wake;
    bit          quiet;
    bit          idle_done;
    int unsigned window_len;
    int unsigned flits_total;
    bit          window_end;
    bit          shed_more;
    bit          restore_one;
    int unsigned next_class;
    int unsigned restore_class;
    int unsigned unshed_next;
    int unsigned next_class_next;
    int unsigned sent_global_next;
    bit          req_now;
    bit          seen;
    bit          still_waking;
    bit          od_restore;
    bit          shed_due;
    int unsigned r;

    for (int p = 0; p < P; p++) begin
      inc_next[p] = 0;
      hit[p]      = 1'b0;
    end
    for (int i = 0; i < P; i++) begin
      if (m_sel_d[i].valid && int'(m_sel_d[i].port) < P) begin
        inc_next[int'(m_sel_d[i].port)]++;
        hit[int'(m_sel_d[i].port)] = 1'b1;
      end
    end

    // Sleep slices
    for (int p = 0; p < P; p++) begin
      wake = m_pending[p] != 0 || m_inc[p] != 0 || hit[p] || col_busy[p] || m_restore[p];
      quiet = !wake && drained[p] && !sweep_busy;
      quiet_now[p] = quiet;
      idle_done = m_idle[p] + 1 >= int'(pwr_cfg.idle_time);
      if (m_req[p]) m_req_next[p] = !wake;
      else m_req_next[p] = !m_block(p) && quiet && idle_done;
    end

    // Restore requests: one reaching the controller in cycle r is seen
    // here in cycle r + 1 and restores the last class shed in cycle r + 2,
    // when a class is shed, no class was restored on demand in cycles
    // r - 32 to r + 1, and no port of the class last restored on demand is
    // still waking or asleep. Such a port counts until it is seen awake.
    req_now = 1'b0;
    for (int i = 0; i < P; i++) if (restore_req[i]) req_now = 1'b1;
    for (int p = 0; p < P; p++) begin
      if (m_od_pending[p] && m_sleep(p) == SleepAwake) m_od_pending[p] = 1'b0;
    end
    still_waking = 1'b0;
    for (int p = 0; p < P; p++) begin
      if (m_od_pending[p] && (m_sleep(p) == SleepWaking || m_sleep(p) == SleepAsleep)) begin
        still_waking = 1'b1;
      end
    end
    r = cycle - 1;
    od_restore = m_demand_d && m_shed_count != 0 && !still_waking &&
        (!m_od_any || m_od_cycle + 32 < r);

    // Consolidation
    window_len = pwr_cfg.window > 4 ? int'(pwr_cfg.window) : 4;
    window_end = m_window + 1 >= window_len;
    flits_total = m_flits + m_sent_global;
    if (flits_total > 65535) flits_total = 65535;
    next_class = GlobalSlots - 1 - m_shed_count;
    restore_class = GlobalSlots - m_shed_count;
    // A window sheds nothing when a request reached the controller during
    // it or the window before.
    seen = m_req_window || req_now;
    shed_due = window_end && flits_total < int'(pwr_cfg.shed_below) &&
        m_shed_count < GlobalSlots && m_unshed >= m_next_class &&
        m_unshed - m_next_class >= int'(pwr_cfg.awake_global_min);
    shed_more = shed_due && !seen && !m_req_before;
    if (shed_due && !shed_more) begin
      blocked_windows++;
      if (req_now && !m_req_window && !m_req_before) race_blocks++;
    end
    restore_one = window_end && !shed_more && flits_total > int'(pwr_cfg.restore_above) &&
        m_shed_count != 0;

    unshed_next = 0;
    next_class_next = 0;
    sent_global_next = 0;
    for (int p = 0; p < P; p++) begin
      if (m_global[p] && !m_class_shed(m_class[p])) unshed_next++;
      if (m_global[p] && m_class[p] == next_class) next_class_next++;
      if (m_global[p] && m_sent_d[p]) sent_global_next++;
      m_shed_q[p] = m_global[p] && m_class_shed(m_class[p]);
    end
    for (int k = 0; k < GlobalSlots; k++) m_class_awake[k] = !m_class_shed(k);

    for (int p = 0; p < P; p++) begin
      if (m_block(p) || m_req_next[p] || !quiet_now[p]) begin
        m_idle[p] = 0;
      end else if (m_idle[p] < 65535) begin
        m_idle[p]++;
      end
      m_restore[p] = (restore_one || od_restore) && m_global[p] && m_class[p] == restore_class;
      if (od_restore) m_od_pending[p] = m_global[p] && m_class[p] == restore_class;
      m_pending[p] = m_pending[p] + m_inc[p] - int'(m_tail_d[p]);
      m_inc[p]     = inc_next[p];
      m_tail_d[p]  = sent_tail[p];
      m_sent_d[p]  = sent[p];
      m_ack_d[p]   = sleep_ack[p];
      m_sel_d[p]   = sel[p];
      m_req_d[p]   = m_req[p];
      m_req[p]     = m_req_next[p];
      m_global[p]  = port_cfg[p].role == RoleGlobal;
      m_class[p]   = class_of(32'(port_cfg[p].far_group), 32'(own.own_group));
    end

    if (shed_more) begin
      m_shed_count++;
      shed_events++;
    end else if (restore_one || od_restore) begin
      m_shed_count--;
      restore_events++;
    end
    if (od_restore) begin
      m_od_any   = 1'b1;
      m_od_cycle = cycle + 1;
      od_events++;
      od_cycles.push_back(cycle + 1);
    end
    if (req_now) request_window[m_window_id] = 1'b1;
    if (window_end) begin
      window_end_id[cycle] = m_window_id;
      m_window_id++;
      m_req_before = seen;
      m_req_window = 1'b0;
    end else begin
      m_req_window = seen;
    end
    m_demand_d    = req_now;
    m_window      = window_end ? 0 : m_window + 1;
    m_flits       = window_end ? 0 : flits_total;
    m_sent_global = sent_global_next;
    m_unshed      = unshed_next;
    m_next_class  = next_class_next;
  endtask

  task automatic model_reset();
    for (int p = 0; p < P; p++) begin
      m_sel_d[p]      = '0;
      m_inc[p]        = 0;
      m_pending[p]    = 0;
      m_tail_d[p]     = 1'b0;
      m_sent_d[p]     = 1'b0;
      m_ack_d[p]      = 1'b0;
      m_req[p]        = 1'b0;
      m_req_d[p]      = 1'b0;
      m_idle[p]       = 0;
      m_global[p]     = 1'b0;
      m_class[p]      = 0;
      m_shed_q[p]     = 1'b0;
      m_restore[p]    = 1'b0;
      m_od_pending[p] = 1'b0;
    end
    m_demand_d   = 1'b0;
    m_req_window = 1'b0;
    m_req_before = 1'b0;
    m_od_any     = 1'b0;
    m_od_cycle   = 0;
    m_window_id  = 0;
    for (int k = 0; k < GlobalSlots; k++) m_class_awake[k] = 1'b1;
    m_shed_count  = 0;
    m_window      = 0;
    m_flits       = 0;
    m_sent_global = 0;
    m_unshed      = 0;
    m_next_class  = 0;
  endtask

  // --------------------------------------------------------------------------
  // Knob setup
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state                = 32'h2545_F491 ^ (seed * 32'h0101_0101 + 1);

    pwr_cfg                  = PwrCfgReset;
    pwr_cfg.idle_time        = 40;
    pwr_cfg.window           = 64;
    pwr_cfg.shed_below       = 24;
    pwr_cfg.restore_above    = 64;
    pwr_cfg.awake_global_min = 3;
    own.own_group            = 10'd500;
    own.own_router           = '0;
    for (int p = 0; p < P; p++) begin
      select_permille[p] = 0;
      port_cfg[p].role = p >= FirstGlobal ? RoleGlobal : (p % 2 == 1 ? RoleLocal : RoleEndpoint);
      port_cfg[p].allowance = '0;
      // Global ports reach the classes 15, 13, 11 and so on, and two share a
      // class so that one shed step can take two ports.
      port_cfg[p].far_group = GroupWidth'((500 + 1 + 15 - 2 * (p - FirstGlobal)) % 513);
    end
    if (P >= 8) begin
      port_cfg[P-1].far_group = port_cfg[P-2].far_group;
    end
    ready_pct    = 70;
    grant_pct    = 80;
    max_delay    = 30;
    entry_max    = 20;
    wake_max     = 40;
    race_ack     = 1'b0;
    packets_left = 0;
    cycle_limit  = 40_000;

    case (test_name)
      "idle": begin
        cycle_limit = 2_000;
      end
      "race": begin
        race_ack    = 1'b1;
        wake_max    = 60;
        cycle_limit = 6_000;
      end
      "entry": begin
        entry_max   = 400;
        cycle_limit = 8_000;
      end
      "held": begin
        pwr_cfg.idle_time = 1;
        max_delay         = 300;
        packets_left      = 60;
        for (int p = 0; p < P; p++) select_permille[p] = 4;
      end
      "parallel": begin
        wake_max    = 200;
        cycle_limit = 6_000;
      end
      "burst": begin
        cycle_limit = 8_000;
      end
      "shed": begin
        pwr_cfg.idle_time = 30;
        cycle_limit       = 30_000;
      end
      "saturate": begin
        // eight global ports full for one window of 9000 cycles
        pwr_cfg.window     = 9000;
        pwr_cfg.shed_below = 20000;
        ready_pct          = 100;
        grant_pct          = 100;
        max_delay          = 0;
        cycle_limit        = 12_000;
      end
      "restore": begin
        // long wakes after a restore of a sleeping port
        ready_pct   = 100;
        grant_pct   = 100;
        max_delay   = 0;
        wake_max    = 200;
        cycle_limit = 8_000;
      end
      "demand": begin
        // shed, then a burst of requests and a long run of them
        cycle_limit = 8_000;
      end
      "demand_race": begin
        // requests placed at and around window ends
        cycle_limit = 8_000;
      end
      "demand_random": begin
        pwr_cfg.idle_time = IdleWidth'(10 + rand32() % 60);
        pwr_cfg.window    = WindowWidth'(4 + rand32() % 60);
        packets_left      = 1500;
        race_ack          = seed % 2 == 0;
        for (int p = 0; p < P; p++) select_permille[p] = rand32() % 12;
      end
      "random": begin
        pwr_cfg.idle_time = IdleWidth'(10 + rand32() % 60);
        pwr_cfg.window    = WindowWidth'(4 + rand32() % 60);
        packets_left      = 1500;
        race_ack          = seed % 2 == 0;
        for (int p = 0; p < P; p++) select_permille[p] = rand32() % 12;
      end
      default: fail("unknown test");
    endcase
  end

  // --------------------------------------------------------------------------
  // Reset and main loop
  // --------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    sweep_busy = 1'b0;
    for (int p = 0; p < P; p++) begin
      sel[p]         = '0;
      sent[p]        = 1'b0;
      sent_tail[p]   = 1'b0;
      drained[p]     = 1'b1;
      col_busy[p]    = 1'b0;
      sleep_ack[p]   = 1'b0;
      restore_req[p] = 1'b0;
    end
    cycle           = 0;
    od_events       = 0;
    blocked_windows = 0;
    race_blocks     = 0;
    demand_pending  = 0;
    shed_rises      = 0;
    awake_rises     = 0;
    last_awake_rise = 0;
    min_awake_gap   = 1_000_000;
    prev_shed_count = 0;
    for (int k = 0; k < GlobalSlots; k++) prev_class_awake[k] = 1'b1;
    next_id          = 0;
    shed_events      = 0;
    restore_events   = 0;
    races            = 0;
    worst_wake_start = 0;
    worst_blocked    = 0;
    saturated        = 1'b0;
    restore_wakes    = 0;
    for (int p = 0; p < P; p++) begin
      held[p]            = 1'b0;
      link_timer[p]      = 0;
      ack_model[p]       = 1'b0;
      selected[p]        = 0;
      delivered[p]       = 0;
      flits_queued[p]    = 0;
      flits_sent[p]      = 0;
      sleep_entries[p]   = 0;
      withdrawals[p]     = 0;
      first_req_cycle[p] = 0;
      wake_start[p]      = 0;
      blocked_wait[p]    = 0;
      sel_visible[p]     = 0;
      sel_previous[p]    = 0;
      sel_next[p]        = 0;
      send_now[p]        = 1'b0;
      send_tail_now[p]   = 1'b0;
    end
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    forever begin
      @(posedge clk);
      step();
      cycle++;
    end
  end

  // --------------------------------------------------------------------------
  // One cycle: compare, model, stimulus
  // --------------------------------------------------------------------------
  task automatic step();
    // Outputs against the model
    for (int p = 0; p < P; p++) begin
      if (sleep_req[p] !== m_req[p]) begin
        fail($sformatf("port %0d out_sleep_req %0b, model %0b", p, sleep_req[p], m_req[p]));
      end
      if (block[p] !== m_block(p)) fail($sformatf("port %0d block differs from the model", p));
      if (sleep_state[p] !== m_sleep(p)) begin
        fail($sformatf(
             "port %0d sleep state %s, model %s", p, sleep_state[p].name(), m_sleep(p).name()));
      end
      if (shed[p] !== m_shed_q[p]) fail($sformatf("port %0d shed differs from the model", p));
    end
    for (int k = 0; k < GlobalSlots; k++) begin
      if (class_awake[k] !== m_class_awake[k]) fail($sformatf("class_awake[%0d] differs", k));
    end

    check_rules();
    model_step();
    for (int p = 0; p < P; p++) begin
      sel_previous[p] = sel_visible[p];
      sel_visible[p]  = 0;
    end
    drive_next();
    for (int p = 0; p < P; p++) begin
      sel_visible[p] = sel_next[p];
      sel_next[p]    = 0;
    end
    finish_check();
  endtask

  // --------------------------------------------------------------------------
  // Rules that hold whatever the model says
  // --------------------------------------------------------------------------
  task automatic check_rules();
    bit waiting;
    int unsigned shed_count;

    // Sheds seen at the outputs two cycles after their window end, never
    // after a window in which or before which a request arrived
    shed_count = 0;
    for (int p = 0; p < P; p++) if (shed[p]) shed_count++;
    if (shed_count > prev_shed_count) begin
      int unsigned id;
      shed_rises++;
      shed_rise_cycles.push_back(cycle);
      if (!window_end_id.exists(cycle - 2)) fail("shed bits rose outside a window end");
      id = window_end_id[cycle-2];
      if (request_window.exists(id) || (id > 0 && request_window.exists(id - 1))) begin
        fail($sformatf("window %0d shed with a restore request in it or the window before", id));
      end
    end
    prev_shed_count = shed_count;

    // Spacing of class restores as class_awake shows them
    for (int k = 0; k < GlobalSlots; k++) begin
      if (class_awake[k] && !prev_class_awake[k]) begin
        if (awake_rises != 0 && cycle - last_awake_rise < min_awake_gap) begin
          min_awake_gap = cycle - last_awake_rise;
        end
        awake_rises++;
        last_awake_rise = cycle;
      end
      prev_class_awake[k] = class_awake[k];
    end
    for (int p = 0; p < P; p++) begin
      // No flit while the lane sleeps, and none lost
      if (fifo_q[p].size() != 0 && (sleep_req[p] || sleep_ack[p])) begin
        fail($sformatf("port %0d offers a flit while sleep request or acknowledge is high", p));
      end
      if (sleep_req[p] && (col_q[p].size() != 0 || fifo_q[p].size() != 0 || held[p]) &&
          !m_req_d[p]) begin
        fail($sformatf("port %0d raised its request with flits queued", p));
      end

      // Only a select of the last two cycles may meet a rising request
      if (sleep_req[p] && !m_req_d[p] &&
          selected[p] - delivered[p] > sel_visible[p] + sel_previous[p]) begin
        fail($sformatf("port %0d raised its request with a packet selected and not sent", p));
      end

      // Request rise and the idle time
      if (sleep_req[p] && !m_req_d[p]) begin
        sleep_entries[p]++;
        if (first_req_cycle[p] == 0) first_req_cycle[p] = cycle;
      end
      if (!sleep_req[p] && m_req_d[p] && !sleep_ack[p] && !m_ack_d[p]) withdrawals[p]++;

      // A select starts the wake within three cycles
      if (wake_start[p] != 0 && !sleep_req[p]) begin
        if (cycle - wake_start[p] > worst_wake_start) worst_wake_start = cycle - wake_start[p];
        wake_start[p] = 0;
      end
      if (wake_start[p] != 0 && cycle - wake_start[p] > 3) begin
        fail($sformatf("port %0d still requests sleep 3 cycles after a select", p));
      end

      // Cycles a queued packet waits on a blocked arbiter
      waiting = selected[p] != delivered[p] && block[p];
      if (waiting) begin
        blocked_wait[p]++;
        if (blocked_wait[p] > worst_blocked) worst_blocked = blocked_wait[p];
        if (blocked_wait[p] > wake_max + 4) begin
          fail($sformatf("port %0d blocked %0d cycles with a packet waiting", p, blocked_wait[p]));
        end
      end else begin
        blocked_wait[p] = 0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus for the next cycle
  // --------------------------------------------------------------------------
  task automatic select(int unsigned input_port, int unsigned port, int unsigned flits);
    packet_t pkt;
    sel[input_port].valid <= 1'b1;
    sel[input_port].port  <= PortWidth'(port);
    pkt.port  = port;
    pkt.flits = flits;
    pkt.due   = cycle + 1 + MinDelay + rand32() % (max_delay + 1);
    pkt.id    = next_id++;
    upstream_q.push_back(pkt);
    selected[port]++;
    sel_next[port]++;
    if (sleep_req[port] || m_req_next[port]) begin
      if (wake_start[port] == 0) wake_start[port] = cycle + 1;
    end
  endtask

  // Keeps a port's column buffer full
  task automatic feed(int unsigned input_port, int unsigned port);
    if (selected[port] - delivered[port] < 4) select(input_port, port, MaxPacketFlits);
  endtask

  task automatic drive_next();
    bit used_input[P];
    bit do_grant;
    int unsigned flit;

    for (int i = 0; i < P; i++) begin
      used_input[i] = 1'b0;
      sel[i] <= '0;
      restore_req[i] <= 1'b0;
    end

    // Restore requests for the cycle being driven, whose window position
    // the model now holds
    case (test_name)
      "demand": begin
        if (cycle + 1 == 1500) begin
          for (int i = 0; i < P; i++) restore_req[i] <= 1'b1;
        end
        if (cycle + 1 >= 1600 && cycle + 1 < 2600) restore_req[(cycle+1)%P] <= 1'b1;
      end
      "demand_race": begin
        case (m_window_id)
          4, 14:   if (m_window == 63) restore_req[3] <= 1'b1;
          8:       if (m_window == 0) restore_req[5] <= 1'b1;
          11:      if (m_window == 62) restore_req[0] <= 1'b1;
          17: begin
            if (m_window == 63) begin
              restore_req[1]   <= 1'b1;
              restore_req[P-1] <= 1'b1;
            end
          end
          default: ;
        endcase
      end
      "demand_random": begin
        if (chance(3)) restore_req[rand32()%P] <= 1'b1;
        if (rand32() % 1000 == 0) begin
          for (int i = 0; i < P; i++) restore_req[i] <= 1'b1;
        end
      end
      default: ;
    endcase

    // The idle test holds a table sweep over its first 100 cycles
    sweep_busy <= test_name == "idle" && cycle + 1 < 100;

    // Directed selects
    case (test_name)
      "race": begin
        // a header selects the port in the cycle its request rises
        if (m_req_next[3] && !m_req_d[3] && races < 3) begin
          select(0, 3, 3);
          used_input[0] = 1'b1;
          races++;
        end
      end
      "entry": begin
        if (m_req[5] && !sleep_ack[5] && cycle - first_req_cycle[5] == 50 && races < 1) begin
          select(1, 5, 2);
          used_input[1] = 1'b1;
          races++;
        end
      end
      "parallel": begin
        // two sleeping ports on one path, selected one cycle apart
        if (cycle == 600 || cycle == 1600) begin
          select(0, 2, 9);
          used_input[0] = 1'b1;
        end
        if (cycle == 601 || cycle == 1601) begin
          select(0, 2 + Cfg.tiles_per_side, 9);
          used_input[0] = 1'b1;
        end
      end
      "burst": begin
        if (cycle == 300 || cycle == 3000) begin
          for (int i = 0; i < P; i++) begin
            select(i, 5, 1 + i % MaxPacketFlits);
            used_input[i] = 1'b1;
          end
        end
      end
      "shed": begin
        // low, high, middle and low load on the global ports
        for (int p = FirstGlobal; p < P; p++) begin
          select_permille[p] = cycle < 6000 ? 2 : cycle < 14000 ? 60 : cycle < 20000 ? 15 : 1;
        end
      end
      "saturate": begin
        if (m_flits == 65535) saturated = 1'b1;
        if (cycle < 9100) begin
          for (int p = FirstGlobal; p < P; p++) begin
            feed(p - FirstGlobal, p);
            used_input[p-FirstGlobal] = 1'b1;
          end
        end
      end
      "restore": begin
        // load on the last two global ports only, after the shed
        for (int p = FirstGlobal; p < P; p++) begin
          if (m_restore[p] && m_req[p]) restore_wakes++;
        end
        if (cycle >= 1500 && cycle < 3000) begin
          feed(0, P - 2);
          feed(1, P - 1);
          used_input[0] = 1'b1;
          used_input[1] = 1'b1;
        end
      end
      default: ;
    endcase

    // Random selects
    for (int i = 0; i < P; i++) begin
      int unsigned port;
      if (used_input[i]) continue;
      port = rand32() % P;
      if (select_permille[port] != 0 && (rand32() % 1000) < select_permille[port] &&
          (test_name == "shed" || packets_left > 0)) begin
        if (packets_left > 0) packets_left--;
        select(i, port, 1 + rand32() % MaxPacketFlits);
      end
    end

    // Packets reach the column buffers
    for (int n = 0; n < upstream_q.size(); n++) begin
      if (upstream_q[n].due <= cycle) begin
        for (int f = upstream_q[n].flits; f >= 1; f--) col_q[upstream_q[n].port].push_back(f);
        flits_queued[upstream_q[n].port] += upstream_q[n].flits;
        upstream_q.delete(n);
        n--;
      end
    end

    for (int p = 0; p < P; p++) begin
      // Egress: this cycle's send and grant, then the send of the next cycle
      do_grant = col_q[p].size() != 0 && fifo_q[p].size() < FifoDepth && !block[p] &&
          chance(grant_pct);
      if (send_now[p]) begin
        flit = fifo_q[p].pop_front();
        if ((flit == 1) != send_tail_now[p]) fail("egress model sent the wrong flit");
        flits_sent[p]++;
        if (flit == 1) delivered[p]++;
      end
      if (do_grant) begin
        flit = col_q[p].pop_front();
        fifo_q[p].push_back(flit);
        held[p] = flit != 1;
      end
      send_now[p]      = fifo_q[p].size() != 0 && chance(ready_pct);
      send_tail_now[p] = send_now[p] && fifo_q[p][0] == 1;
      sent[p]      <= send_now[p];
      sent_tail[p] <= send_tail_now[p];
      drained[p]   <= fifo_q[p].size() == 0 && !held[p];
      col_busy[p]  <= col_q[p].size() != 0;

      // Link: acknowledge only under a request, lower within the wake time
      if (ack_model[p]) begin
        if (!sleep_req[p]) begin
          if (link_timer[p] == 0) ack_model[p] = 1'b0;
          else link_timer[p]--;
        end
      end else if (sleep_req[p]) begin
        if (race_ack && !m_req_next[p]) begin
          // acknowledge in the cycle the request falls
          ack_model[p]  = 1'b1;
          link_timer[p] = wake_max;
        end else if (link_timer[p] == 0) begin
          ack_model[p] = 1'b1;
          link_timer[p] = test_name == "restore" ? wake_max / 2 + rand32() % (wake_max / 2 + 1) :
              rand32() % (wake_max + 1);
        end else begin
          link_timer[p]--;
        end
      end else begin
        link_timer[p] = test_name == "entry" ? entry_max : rand32() % (entry_max + 1);
      end
      sleep_ack[p] <= ack_model[p];
    end
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  task automatic finish_check();
    bit all_asleep;
    bit all_done;
    int unsigned awake_global;

    if (cycle > cycle_limit) begin
      for (int p = 0; p < P; p++) begin
        $display("port %0d: req %0b ack %0b selected %0d delivered %0d col %0d fifo %0d", p,
                 sleep_req[p], sleep_ack[p], selected[p], delivered[p], col_q[p].size(),
                 fifo_q[p].size());
      end
      fail($sformatf("watchdog at cycle %0d", cycle));
    end

    all_done = packets_left == 0 && upstream_q.size() == 0;
    for (int p = 0; p < P; p++) begin
      if (selected[p] != delivered[p]) all_done = 1'b0;
    end
    if (test_name == "shed" && cycle < 26000) all_done = 1'b0;
    if (test_name == "parallel" && cycle < 2000) all_done = 1'b0;
    if (test_name == "burst" && cycle < 3100) all_done = 1'b0;
    if (test_name == "saturate" && cycle < 9100) all_done = 1'b0;
    if (test_name == "restore" && cycle < 3000) all_done = 1'b0;
    if (test_name == "demand" && cycle < 6000) all_done = 1'b0;
    if (test_name == "demand_race" && cycle < 2000) all_done = 1'b0;
    if (test_name == "demand_random" && cycle < 3000) all_done = 1'b0;
    if (test_name == "race" && races < 3) all_done = 1'b0;
    if (test_name == "entry" && races < 1) all_done = 1'b0;

    all_asleep = 1'b1;
    for (int p = 0; p < P; p++) begin
      if (!(sleep_req[p] && sleep_ack[p])) all_asleep = 1'b0;
    end
    if (!(all_done && all_asleep)) return;

    // Every packet left whole, and every port slept again
    for (int p = 0; p < P; p++) begin
      if (flits_sent[p] != flits_queued[p] || col_q[p].size() != 0 || fifo_q[p].size() != 0) begin
        fail($sformatf("port %0d: %0d flits queued, %0d sent", p, flits_queued[p], flits_sent[p]));
      end
      if (m_pending[p] != 0) fail($sformatf("port %0d: model pending count not zero", p));
    end

    // Test-specific checks
    case (test_name)
      "idle": begin
        for (int p = 0; p < P; p++) begin
          if (first_req_cycle[p] != 32'(pwr_cfg.idle_time) + 100) begin
            fail($sformatf(
                 "port %0d request rose at cycle %0d, idle time %0d",
                 p,
                 first_req_cycle[p],
                 pwr_cfg.idle_time
                 ));
          end
        end
      end
      "race": begin
        if (withdrawals[3] + sleep_entries[3] < 4) fail("the race did not withdraw the request");
      end
      "entry": begin
        if (withdrawals[5] == 0) fail("no withdrawal before the acknowledge");
      end
      "parallel", "held", "burst": begin
        if (worst_wake_start > 3) fail("a wake started late");
      end
      "shed": begin
        if (shed_events < NumGlobal - 3 || restore_events == 0) begin
          fail($sformatf("%0d shed and %0d restore steps", shed_events, restore_events));
        end
        awake_global = 0;
        for (int p = FirstGlobal; p < P; p++) if (!shed[p]) awake_global++;
        if (awake_global < 32'(pwr_cfg.awake_global_min)) fail("shed below the minimum");
        for (int p = FirstGlobal; p < P; p++) begin
          for (int q = FirstGlobal; q < P; q++) begin
            if (shed[p] && !shed[q] && global_class(q) > global_class(p)) begin
              fail($sformatf("port %0d shed before port %0d of a higher class", p, q));
            end
          end
        end
      end
      "saturate": begin
        if (!saturated) fail("the window count never saturated");
        if (shed_events != 0) fail($sformatf("%0d shed steps after a full window", shed_events));
      end
      "restore": begin
        if (restore_wakes == 0) fail("no restore woke a sleeping port");
      end
      "demand": begin
        int unsigned burst_restores = 0;
        int unsigned run_restores = 0;
        foreach (od_cycles[n]) begin
          if (od_cycles[n] >= 1500 && od_cycles[n] < 1600) burst_restores++;
          if (od_cycles[n] >= 1600 && od_cycles[n] < 2700) run_restores++;
        end
        if (burst_restores != 1) begin
          fail($sformatf("a burst from every input restored %0d classes", burst_restores));
        end
        if (run_restores < 2) fail($sformatf("%0d restores under steady requests", run_restores));
        if (min_awake_gap < 35) fail($sformatf("classes restored %0d cycles apart", min_awake_gap));
        foreach (shed_rise_cycles[n]) begin
          if (shed_rise_cycles[n] > 1502 && shed_rise_cycles[n] < 2600 + 64) begin
            fail($sformatf("shed at cycle %0d while requests arrive", shed_rise_cycles[n]));
          end
        end
        if (shed_rise_cycles.size() == 0 || shed_rise_cycles[$] < 2600 + 128) begin
          fail("shedding did not resume after the requests");
        end
      end
      "demand_race": begin
        if (race_blocks < 2)
          fail($sformatf("%0d sheds blocked by a last-cycle request", race_blocks));
        if (blocked_windows < 8) fail($sformatf("%0d windows blocked", blocked_windows));
        if (od_events < 3) fail($sformatf("%0d on-demand restores", od_events));
      end
      "demand_random": begin
        if (od_events == 0 || blocked_windows == 0) begin
          fail($sformatf("%0d on-demand restores, %0d windows blocked", od_events, blocked_windows
               ));
        end
      end
      default: ;
    endcase

    $display("stats: %0d cycles, %0d shed, %0d restore, worst wake start %0d, worst block %0d",
             cycle, shed_events, restore_events, worst_wake_start, worst_blocked);
    $display("demand: %0d on-demand restores, %0d windows blocked, %0d at a window end", od_events,
             blocked_windows, race_blocks);
    $display("PASS %s", test_name);
    $finish;
  endtask

endmodule
