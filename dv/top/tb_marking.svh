// ============================================================================
// tb_marking.svh : congestion marking checker and tests
// ============================================================================

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
localparam int MarkKOffset = 'h0C00;
localparam int MarkSlopeOffset = 'h0C04;
localparam int MarkSetStride = 8;
localparam logic [31:0] MarkKMask = 32'h8000_FFFF;
localparam logic [31:0] MarkSlopeMask = 32'h0000_FFFF;

`ifdef ELH_PRESET_FORMAL
localparam int MarkQueueLimit = T * RowDepth + 2;
`else
localparam int MarkQueueLimit = T * RowDepth + 4;
`endif

// Draws below this value have a probability of 1/8
localparam int MarkLowDraw = 1 << 21;

function automatic logic [31:0] mark_k_value(bit enable, int kmin, int kmax);
  return (32'(enable) << 31) | (32'(kmax & 'hFF) << 8) | 32'(kmin & 'hFF);
endfunction

task automatic mark_write_k(int set, logic [31:0] value);
  env.mark_begin($time / ClkPeriod);
  env.mark_k[set] = value & MarkKMask;
  reg_write(MarkKOffset + MarkSetStride * set, value);
  env.mark_end($time / ClkPeriod);
endtask

task automatic mark_write_slope(int set, logic [31:0] value);
  env.mark_begin($time / ClkPeriod);
  env.mark_slope[set] = value & MarkSlopeMask;
  reg_write(MarkSlopeOffset + MarkSetStride * set, value);
  env.mark_end($time / ClkPeriod);
endtask

// The slope goes first, because the enable sits in MARK_K
task automatic mark_program(int set, bit enable, int kmin, int kmax, int slope);
  mark_write_slope(set, 32'(slope));
  mark_write_k(set, mark_k_value(enable, kmin, kmax));
endtask

// Counter 15 of every port against the headers the scoreboard saw marked.
// Only exact once the router has drained.
task automatic check_marked_counters(string where);
  logic [31:0] low;
  logic [31:0] high;
  bit err;
  longint value;
  for (int p = 0; p < P; p++) begin
    apb_read(counter_addr(p, MarkedCounter), low, err);
    if (!Cfg.en_counters) begin
      if (!err) env.fail($sformatf("%s: port %0d marked counter read without PSLVERR", where, p));
      continue;
    end
    if (err) env.fail($sformatf("%s: port %0d marked counter low word: PSLVERR", where, p));
    reg_read(counter_addr(p, MarkedCounter) + 4, high);
    value = {high, low};
    if (value != env.marked[p])
      env.fail(
          $sformatf(
          "%s: port %0d marked counter reads %0d, scoreboard %0d", where, p, value, env.marked[p]));
  end
endtask

// ----------------------------------------------------------------------------
// Decision checker
// ----------------------------------------------------------------------------
// Sampled on the falling edge, so every hook shows its value of the cycle
// that began at the last rising edge. A head granted in a cycle is paired
// with the next head that its port shows at the pins.
int   mark_queue_history      [P] [2];
int   mark_draw_last          [P];
int   mark_settled;
int   mark_queue_max          [P];

bit   mark_tracing;
bit   mark_trace_decision     [P] [$];
real  mark_trace_chance       [P] [$];
bit   mark_trace_low          [P] [$];

logic cover_mark_below = 1'b0;
logic cover_mark_ramp = 1'b0;
logic cover_mark_above = 1'b0;

function automatic int mark_queue_of(int port);
`ifndef ELH_TB_NO_PEEK
  return int'(u_dut.mark_queue[port]);
`else
  return -1;
`endif
endfunction

`ifndef ELH_TB_NO_PEEK
always @(negedge clk) begin
  longint cycle;
  int queued;
  int older;
  int draw;
  int set;
  bit decision;
  bit grant;
  bit below;
  bit ramp;
  bit above;
  mark_grant_t record;
  below = 1'b0;
  ramp  = 1'b0;
  above = 1'b0;
  if (env != null && !rst_n) begin
    mark_settled = 0;
  end else if (env != null) begin
    env.mark_hooks = 1'b1;
    cycle = $time / ClkPeriod;
    for (int p = 0; p < P; p++) begin
      queued   = int'(u_dut.mark_queue[p]);
      draw     = int'(u_dut.mark_draw[p]);
      decision = u_dut.mark_decision[p];
      grant    = u_dut.mark_grant[p];
      older    = mark_queue_history[p][1];

      // Queue bounds
      if (queued > MarkQueueLimit)
        env.fail($sformatf("port %0d: mark_queue %0d above %0d", p, queued, MarkQueueLimit));
      if (out_valid[p] && queued == 0)
        env.fail($sformatf("port %0d: mark_queue 0 with a flit at the egress pins", p));
      if (queued > mark_queue_max[p]) mark_queue_max[p] = queued;

      // Decision of this cycle from the queue two cycles back
      if (mark_settled >= 4) begin
        if (!env.mark_legal(p, cycle, older, mark_draw_last[p], decision)) begin
          env.fail($sformatf(
                   "port %0d cycle %0d: mark_decision %0d with queue %0d two cycles before, draw %06h the cycle before, role set %0d, MARK_K %08h, MARK_SLOPE %08h",
                   p,
                   cycle,
                   decision,
                   older,
                   mark_draw_last[p],
                   env.mark_set(
                       p
                   ),
                   env.mark_set(
                       p
                   ) < 0 ? 32'h0 : env.mark_k[env.mark_set(
                       p
                   )],
                   env.mark_set(
                       p
                   ) < 0 ? 32'h0 : env.mark_slope[env.mark_set(
                       p
                   )]
                   ));
        end
        set = env.mark_set(p);
        if (grant && set >= 0 && env.mark_k[set][31]) begin
          if (older >= int'(env.mark_k[set][15:8])) above = 1'b1;
          else if (older <= int'(env.mark_k[set][7:0])) below = 1'b1;
          else ramp = 1'b1;
        end
        if (mark_tracing) begin
          mark_trace_decision[p].push_back(decision);
          mark_trace_chance[p].push_back(set < 0 ? 0.0 : env.mark_probability(
                                         env.mark_k[set], env.mark_slope[set], older));
          mark_trace_low[p].push_back(mark_draw_last[p] < MarkLowDraw);
        end
      end
      if (grant) begin
        record.decision = decision;
        record.flits = older;
        record.cycle = cycle;
        env.grants[p].push_back(record);
      end

      mark_queue_history[p][1] = mark_queue_history[p][0];
      mark_queue_history[p][0] = queued;
      mark_draw_last[p] = draw;
    end
    mark_settled++;
  end
  cover_mark_below <= below;
  cover_mark_ramp  <= ramp;
  cover_mark_above <= above;
end

// ----------------------------------------------------------------------------
// Cover points
// ----------------------------------------------------------------------------
c_mark_below :
cover property (@(posedge clk) cover_mark_below);
c_mark_ramp :
cover property (@(posedge clk) cover_mark_ramp);
c_mark_above :
cover property (@(posedge clk) cover_mark_above);
`endif

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------
task automatic mark_need_hooks();
`ifdef ELH_TB_NO_PEEK
  env.fail("this test reads the marking hooks of the design");
`endif
endtask

function automatic void mark_used_ports(ref int ports[$], input int skip[$]);
  bit skipped;
  ports.delete();
  for (int p = 0; p < P; p++) begin
    if (env.role[p] == RoleUnused) continue;
    skipped = 1'b0;
    foreach (skip[i]) if (skip[i] == p) skipped = 1'b1;
    if (!skipped) ports.push_back(p);
  end
endfunction

// Quarter line rate, as a slow far end would drain
task automatic mark_slow(int port);
  env.drain_num[port] = ReadyNum;
  env.drain_den[port] = 4 * ReadyDen;
endtask

task automatic mark_restore_drains();
  for (int p = 0; p < P; p++) begin
    env.drain_num[p] = 1;
    env.drain_den[p] = 1;
  end
endtask

// One cycle of traffic: every source with room sends a short packet, to one
// of the hot ports with the given share and otherwise to any output
task automatic mark_cycle(ref int sources[$], ref int hot[$], input int share);
  int dst;
  foreach (sources[i]) begin
    if (env.queued_flits(sources[i]) >= 2 * MaxPacketFlits) continue;
    if (env.rand_range(0, 99) < share) dst = hot[$urandom%hot.size()];
    else dst = env.pick_output();
    void'(env.packet_to(sources[i], dst, env.rand_range(1, 4)));
  end
  @(posedge clk);
endtask

task automatic mark_drain(int limit);
  mark_restore_drains();
  foreach (env.ready_hold[p]) env.ready_hold[p] = 1'b0;
  wait_quiet(limit);
  for (int p = 0; p < P; p++) begin
    if (mark_queue_of(p) > 0)
      env.fail($sformatf("port %0d: mark_queue %0d with the router drained", p, mark_queue_of(p)));
  end
endtask

function automatic real mark_distance(real seen, real expected);
  return seen > expected ? seen - expected : expected - seen;
endfunction

function automatic longint mark_now();
  return $time / ClkPeriod;
endfunction

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Reset values and fields, then congestion without a single mark
task automatic test_mark_off();
  logic [31:0] data;
  logic [31:0] value;
  int endpoints[$];
  int globals[$];
  int hot[$];
  int sources[$];
  longint total;
  boot_awake();
  mark_need_hooks();

  // Registers
  for (int r = 0; r < MarkSets; r++) begin
    reg_expect(MarkKOffset + MarkSetStride * r, 32'h0, $sformatf("MARK_K[%0d]", r));
    reg_expect(MarkSlopeOffset + MarkSetStride * r, 32'h0, $sformatf("MARK_SLOPE[%0d]", r));
  end
  for (int r = 0; r < MarkSets; r++) begin
    value = $urandom;
    mark_write_k(r, value);
    reg_expect(MarkKOffset + MarkSetStride * r, value & MarkKMask, $sformatf("MARK_K[%0d]", r));
    value = $urandom;
    mark_write_slope(r, value);
    reg_expect(MarkSlopeOffset + MarkSetStride * r, value & MarkSlopeMask, $sformatf(
               "MARK_SLOPE[%0d]", r));
    mark_program(r, 1'b0, 0, 0, 0);
  end
  reg_read('h0BFC, data, 1'b1);
  reg_read('h0C18, data, 1'b1);
  reg_write('h0C18, 32'h8000_0000, 1'b1);

  // Congestion with marking off
  set_line_rate();
  env.interleave = 1'b1;
  env.gen_ect_permille = 1000;
  env.gen_ce_permille = 20;
  ports_of(RoleEndpoint, endpoints);
  ports_of(RoleGlobal, globals);
  hot.push_back(endpoints[$urandom%endpoints.size()]);
  hot.push_back(globals[$urandom%globals.size()]);
  foreach (hot[i]) mark_slow(hot[i]);
  mark_used_ports(sources, hot);
  repeat (5000) mark_cycle(sources, hot, 60);
  mark_drain(60000);

  total = 0;
  foreach (env.marked[p]) total += env.marked[p];
  foreach (hot[i]) begin
    $display("mark_off: port %0d queue peaked at %0d flits", hot[i], mark_queue_max[hot[i]]);
    if (mark_queue_max[hot[i]] < 24)
      env.fail(
          $sformatf(
          "hot port %0d queue peaked at %0d flits, no congestion", hot[i], mark_queue_max[hot[i]]));
  end
  if (total != 0) env.fail($sformatf("%0d headers marked with marking off", total));
endtask

// kmin = kmax = 0 on some roles: every ect header of their ports is marked
task automatic test_mark_zero();
  int enabled;
  int set;
  longint marked_total;
  longint ect_total[2];
  boot_awake();
  env.interleave = 1'b1;
  env.gen_ect_permille = 500;
  env.gen_ce_permille = 50;
  enabled = env.rand_range(1, (1 << MarkSets) - 2);
  for (int r = 0; r < MarkSets; r++) if (enabled[r]) mark_program(r, 1'b1, 0, 0, 0);
  set_line_rate();
  generate_all(1'b1);
  run_cycles(3000);
  generate_all(1'b0);
  wait_quiet(30000);

  ect_total = '{0, 0};
  marked_total = 0;
  for (int p = 0; p < P; p++) begin
    set = env.mark_set(p);
    if (set < 0) continue;
    ect_total[enabled[set]] += env.ect_heads[p];
    marked_total += env.marked[p];
    if (enabled[set] && env.marked[p] != env.ect_heads[p])
      env.fail($sformatf(
               "port %0d (%s, marking on): %0d of %0d ect headers marked",
               p,
               role_name(
                   env.role[p]
               ),
               env.marked[p],
               env.ect_heads[p]
               ));
    if (!enabled[set] && env.marked[p] != 0)
      env.fail(
          $sformatf(
          "port %0d (%s, marking off): %0d headers marked", p, role_name(env.role[p]), env.marked[p]
          ));
  end
  $display("mark_zero: role sets %03b on, %0d ect headers marked, %0d left on other roles",
           enabled, marked_total, ect_total[0]);
  if (ect_total[0] == 0 || ect_total[1] == 0)
    env.fail("no ect header left on the ports of one kind");
endtask

// DCTCP step on a port held with a full backlog
task automatic test_mark_step();
  localparam int Step = 16;
  localparam int Full = 2 * Step;
  int endpoints[$];
  int hot[$];
  int sources[$];
  int hot_port;
  int queued;
  int lowest;
  int checked;
  int idle_peak[P];
  int idle_marked[P];
  longint full_cycle;
  longint stop_cycle;
  elh_tb_packet pkt;
  boot_awake();
  mark_need_hooks();
  set_line_rate();
  env.interleave = 1'b1;
  env.gen_ect_permille = 1000;
  env.gen_ce_permille = 20;
  ports_of(RoleEndpoint, endpoints);
  hot_port = endpoints[$urandom%endpoints.size()];
  hot.push_back(hot_port);
  mark_used_ports(sources, hot);
  mark_program(0, 1'b1, Step, Step, 0);
  mark_slow(hot_port);

  full_cycle = -1;
  idle_peak = '{default: 0};
  idle_marked = '{default: 0};
  lowest = 255;
  for (int c = 0; c < 8000; c++) begin
    queued = mark_queue_of(hot_port);
    if (full_cycle >= 0 && queued < lowest) lowest = queued;
    if (full_cycle < 0 && queued >= Full) full_cycle = mark_now();
    foreach (idle_peak[p]) if (mark_queue_of(p) > idle_peak[p]) idle_peak[p] = mark_queue_of(p);
    mark_cycle(sources, hot, 75);
  end
  stop_cycle = mark_now();
  mark_drain(60000);

  if (full_cycle < 0)
    env.fail(
        $sformatf(
        "port %0d queue peaked at %0d flits, below %0d", hot_port, mark_queue_max[hot_port], Full));
  if (lowest < Step)
    env.fail($sformatf(
             "port %0d queue fell to %0d flits after it was full, below the step", hot_port, lowest
             ));

  // Every ect header granted at the full port is marked
  checked = 0;
  foreach (env.pkts[id]) begin
    pkt = env.pkts[id];
    if (pkt.done && pkt.marked && pkt.t_grant <= stop_cycle) idle_marked[pkt.out_port]++;
    if (!pkt.done || pkt.out_port != hot_port) continue;
    if (!pkt.taken[0].data[EctBit] || pkt.taken[0].data[CeBit]) continue;
    if (pkt.t_grant < full_cycle + 2 || pkt.t_grant > stop_cycle) continue;
    checked++;
    if (!pkt.marked)
      env.fail($sformatf(
               "packet %0d granted on port %0d in cycle %0d with queue %0d was not marked",
               pkt.id,
               hot_port,
               pkt.t_grant,
               pkt.mark_queue
               ));
  end
  $display("mark_step: port %0d full from cycle %0d, lowest queue %0d, %0d ect headers marked",
           hot_port, full_cycle, lowest, checked);
  if (checked < 100)
    env.fail($sformatf("only %0d ect headers left port %0d while it was full", checked, hot_port));

  // Idle ports of the same role, up to the end of the traffic
  foreach (endpoints[i]) begin
    if (endpoints[i] == hot_port) continue;
    if (idle_marked[endpoints[i]] != 0 || idle_peak[endpoints[i]] >= Step)
      env.fail($sformatf(
               "idle port %0d: %0d headers marked, queue peaked at %0d",
               endpoints[i],
               idle_marked[endpoints[i]],
               idle_peak[endpoints[i]]
               ));
  end
endtask

// A port starved behind a hot port of its tile column keeps a short queue.
// One tile row feeds it on one VC, so its queue is at most the entries that
// the VC may take in one column buffer plus the egress FIFO.
localparam int StarvedHeld = int'(Cfg.col_buf_depth) - NumVcs + 1 + int'(Cfg.egress_fifo_depth);

bit     starved_checking;
int     starved_ports       [2];
int     starved_queue_before[2];
bit     starved_sent_before [2];
longint starved_queue_errors[2];

// Queue steps against the egress of the same port
always @(negedge clk) begin
  int queued;
  for (int k = 0; k < 2; k++) begin
    queued = mark_queue_of(starved_ports[k]);
    if (starved_checking) begin
      if (queued < starved_queue_before[k] - int'(starved_sent_before[k]) ||
          queued > starved_queue_before[k] + T)
        starved_queue_errors[k]++;
    end
    starved_queue_before[k] = queued;
    starved_sent_before[k]  = out_valid[starved_ports[k]] && out_ready[starved_ports[k]];
  end
end

task automatic test_mark_starved();
  localparam int Step = StarvedHeld + 1;
  localparam int LoadPercent = 25;
  localparam int Backlog = 24;
  localparam int Cycles = 6000;
  int hot_port;
  int starved;
  int feed_row;
  int hot_row;
  int row_sources[T];
  int targets[$];
  int skip[$];
  int sources[$];
  int feeders;
  int source;
  int next_length[P];
  longint credit[P];
  longint offered;
  int delivered;
  int hot_marked;
  int starved_marked;
  int hot_peak;
  int starved_peak;
  int commit_count;
  int commit_peak;
  longint first;
  longint last;
  longint waited;
  longint stop_cycle;
  real mean_wait;
  elh_tb_packet pkt;
  boot_awake();
  mark_need_hooks();
  set_line_rate();
  env.interleave = 1'b1;
  env.gen_ect_permille = 1000;
  env.gen_ce_permille = 0;

  // Two local ports of one tile column
  hot_port = -1;
  starved = -1;
  for (int c = 0; c < T && starved < 0; c++) begin
    hot_port = -1;
    for (int r = 0; r < T; r++) begin
      if (env.role[r*T+c] != RoleLocal) continue;
      if (hot_port < 0) hot_port = r * T + c;
      else if (starved < 0) starved = r * T + c;
    end
  end
  if (starved < 0) env.fail("role plan has no tile column with two local ports");
  targets.push_back(hot_port);
  targets.push_back(starved);
  skip = targets;
  for (int p = 0; p < P; p++) if (env.role[p] == RoleGlobal) skip.push_back(p);
  mark_used_ports(sources, skip);
  mark_program(1, 1'b1, Step, Step, 0);
  mark_slow(hot_port);

  // Feeding row and a second row for the hot port
  row_sources = '{default: 0};
  foreach (sources[i]) row_sources[sources[i]/T]++;
  feed_row = 0;
  for (int r = 1; r < T; r++) if (row_sources[r] > row_sources[feed_row]) feed_row = r;
  hot_row = -1;
  for (int r = 1; r < T && hot_row < 0; r++)
    if (row_sources[(feed_row+r)%T] > 0) hot_row = (feed_row + r) % T;
  if (hot_row < 0) env.fail("role plan has sources in one tile row only");
  feeders = row_sources[feed_row];

  // The feeding row offers the starved port a fixed share of its line rate,
  // queued on VC 0 behind hot packets that keep Backlog flits at each of
  // its ports. The second row keeps the hot port's other column buffer full.
  next_length = '{default: 0};
  credit = '{default: 0};
  offered = 0;
  hot_peak = 0;
  starved_peak = 0;
  starved_ports = '{hot_port, starved};
  starved_checking = 1'b1;
  for (int c = 0; c < Cycles; c++) begin
    foreach (sources[i]) begin
      source = sources[i];
      if (source / T == feed_row) begin
        if (next_length[source] == 0) next_length[source] = env.rand_range(1, 4);
        credit[source] += longint'(LoadPercent * ReadyNum);
        if (credit[source] >= longint'(next_length[source] * 100 * ReadyDen * feeders)) begin
          credit[source] -= longint'(next_length[source] * 100 * ReadyDen * feeders);
          void'(env.packet_to(source, starved, next_length[source], 0, 0));
          offered += longint'(next_length[source]);
          next_length[source] = 0;
        end
        if (env.queued_flits(source) + env.up_occ[source][0] < Backlog)
          void'(env.packet_to(source, hot_port, env.rand_range(1, 4), 0, 0));
      end else if (source / T == hot_row && env.queued_flits(source) < 2 * MaxPacketFlits) begin
        void'(env.packet_to(source, hot_port, env.rand_range(1, 4), 0, 0));
      end
    end
    if (mark_queue_of(hot_port) > hot_peak) hot_peak = mark_queue_of(hot_port);
    if (mark_queue_of(starved) > starved_peak) starved_peak = mark_queue_of(starved);
    @(posedge clk);
  end
  stop_cycle = mark_now();
  commit_read(starved, commit_count, commit_peak, first, last);

  // The backlog floods both ports once the slow one drains at full rate, so
  // only grants up to the end of the traffic are judged
  mark_drain(60000);
  starved_checking = 1'b0;
  delivered = 0;
  waited = 0;
  hot_marked = 0;
  starved_marked = 0;
  foreach (env.pkts[id]) begin
    pkt = env.pkts[id];
    if (!pkt.done || pkt.t_grant > stop_cycle) continue;
    if (pkt.out_port == hot_port && pkt.marked) hot_marked++;
    if (pkt.out_port != starved) continue;
    delivered++;
    waited += (pkt.t_out - pkt.t_in) / ClkPeriod;
    if (pkt.marked) starved_marked++;
  end
  mean_wait = delivered > 0 ? real'(waited) / real'(delivered) : 0.0;
  $display(
      "mark_starved: hot port %0d marked %0d, queue peak %0d; port %0d offered %0.1f%% of line rate, committed peak %0d, marked %0d, queue peak %0d (%0d in the whole test), %0d packets waited %0.1f cycles on average",
      hot_port, hot_marked, hot_peak, starved,
      100.0 * real'(offered) * real'(ReadyDen) / (real'(ReadyNum) * real'(Cycles)), commit_peak,
      starved_marked, starved_peak, mark_queue_max[starved], delivered, mean_wait);
  if (hot_marked == 0) env.fail($sformatf("hot port %0d marked nothing", hot_port));
  if (delivered < 50) env.fail($sformatf("only %0d packets left port %0d", delivered, starved));
  if (mean_wait < real'(4 * LatencyLimit))
    env.fail($sformatf("packets for port %0d waited only %0.1f cycles", starved, mean_wait));
  if (commit_peak < Step)
    env.fail(
        $sformatf(
        "port %0d committed count peaked at %0d, below the step of %0d", starved, commit_peak, Step
        ));
  if (mark_queue_max[starved] > StarvedHeld)
    env.fail($sformatf(
             "starved port %0d: queue reached %0d, above the %0d flits of one row",
             starved,
             mark_queue_max[starved],
             StarvedHeld
             ));
  for (int k = 0; k < 2; k++)
    if (starved_queue_errors[k] != 0)
      env.fail($sformatf(
               "port %0d: %0d queue steps not matched by its egress and column writes",
               starved_ports[k],
               starved_queue_errors[k]
               ));
  if (starved_peak >= Step || starved_marked != 0)
    env.fail($sformatf(
             "starved port %0d: queue peaked at %0d, %0d headers marked",
             starved,
             starved_peak,
             starved_marked
             ));
endtask

// RED ramp on every role: marks within a binomial bound of the ramp
task automatic test_mark_ramp();
  int endpoints[$];
  int locals[$];
  int globals[$];
  int hot[$];
  int sources[$];
  int kmin;
  int slope;
  real sigma;
  boot_awake();
  mark_need_hooks();
  set_line_rate();
  env.interleave = 1'b1;
  env.gen_ect_permille = 1000;
  env.gen_ce_permille = 20;
  kmin = env.rand_range(0, 4);
  slope = env.rand_range('h8000, 'hFFFF);
  for (int r = 0; r < MarkSets; r++) mark_program(r, 1'b1, kmin, MarkQueueLimit, slope);
  ports_of(RoleEndpoint, endpoints);
  ports_of(RoleLocal, locals);
  ports_of(RoleGlobal, globals);
  hot.push_back(endpoints[$urandom%endpoints.size()]);
  hot.push_back(locals[$urandom%locals.size()]);
  hot.push_back(globals[$urandom%globals.size()]);
  foreach (hot[i]) mark_slow(hot[i]);
  mark_used_ports(sources, hot);
  env.ramp_on = 1'b1;
  repeat (10000) mark_cycle(sources, hot, 50);
  mark_drain(60000);
  env.ramp_on = 1'b0;

  sigma = $sqrt(env.ramp_variance);
  $display(
      "MEASURE mark_ramp kmin %0d kmax %0d slope %0d: %0d ect headers, %0d marked, %0.1f expected, sigma %0.1f",
      kmin, MarkQueueLimit, slope, env.ramp_heads, env.ramp_marks, env.ramp_mean, sigma);
  if (env.ramp_mean < 50.0)
    env.fail($sformatf("only %0.1f marks expected, too few to judge", env.ramp_mean));
  if (mark_distance(real'(env.ramp_marks), env.ramp_mean) > 4.0 * sigma + 1.0)
    env.fail($sformatf(
             "%0d of %0d ect headers marked, ramp expects %0.1f within %0.1f",
             env.ramp_marks,
             env.ramp_heads,
             env.ramp_mean,
             4.0 * sigma + 1.0
             ));
endtask

// Joint count of two traces against its expectation, lag cycles apart
function automatic string mark_joint(int a, int b, int lag, bit draws);
  int  count;
  int  joint;
  real expected;
  real variance;
  real chance;
  count = mark_trace_decision[a].size() - lag;
  joint = 0;
  expected = 0.0;
  variance = 0.0;
  for (int t = 0; t < count; t++) begin
    if (draws) begin
      if (mark_trace_low[a][t] && mark_trace_low[b][t+lag]) joint++;
      chance = 1.0 / 64.0;
    end else begin
      if (mark_trace_decision[a][t] && mark_trace_decision[b][t+lag]) joint++;
      chance = mark_trace_chance[a][t] * mark_trace_chance[b][t+lag];
    end
    expected += chance;
    variance += chance * (1.0 - chance);
  end
  if (mark_distance(real'(joint), expected) > 5.0 * $sqrt(variance) + 1.0)
    return $sformatf(
        "ports %0d and %0d %0d cycles apart: %0s together %0d times in %0d cycles, expected %0.1f",
        a,
        b,
        lag,
        draws ? "draws below 2^21" : "marked",
        joint,
        count,
        expected
    );
  return "";
endfunction

// Ports held with fixed queues: decisions and draws of every port and pair
// uncorrelated at lags 0 to 4
task automatic test_mark_pairs();
  localparam int Window = 20000;
  int used[$];
  int none[$];
  int judged[$];
  int differ;
  real mean;
  string reason;
  boot_awake();
  mark_need_hooks();
  env.gen_ect_permille = 1000;
  for (int r = 0; r < MarkSets; r++) mark_program(r, 1'b1, 0, 255, 'hFFFF);
  mark_used_ports(used, none);
  foreach (used[i]) env.ready_hold[used[i]] = 1'b1;
  foreach (used[i]) begin
    for (int k = 0; k < 8; k++)
    void'(env.packet_to(used[env.rand_range(0, used.size()-1)], used[i], env.rand_range(1, 4)));
  end
  run_cycles(3000);

  mark_tracing = 1'b1;
  run_cycles(Window);
  mark_tracing = 1'b0;

  // Ports with a fair chance to mark
  foreach (used[i]) begin
    mean = 0.0;
    foreach (mark_trace_chance[used[i]][t]) mean += mark_trace_chance[used[i]][t];
    mean /= real'(mark_trace_chance[used[i]].size());
    $display("mark_pairs: port %0d queue %0d, mark chance %0.3f", used[i], mark_queue_of(used[i]),
             mean);
    if (mean >= 0.02) judged.push_back(used[i]);
  end
  if (judged.size() < 4) env.fail($sformatf("only %0d ports hold a queue", judged.size()));

  foreach (used[i]) begin
    for (int lag = 1; lag <= 4; lag++) begin
      reason = mark_joint(used[i], used[i], lag, 1'b1);
      if (reason != "") env.fail(reason);
    end
  end
  foreach (judged[i]) begin
    for (int lag = 1; lag <= 4; lag++) begin
      reason = mark_joint(judged[i], judged[i], lag, 1'b0);
      if (reason != "") env.fail(reason);
    end
  end
  foreach (used[i]) begin
    foreach (used[j]) begin
      if (j == i) continue;
      for (int lag = j < i ? 1 : 0; lag <= 4; lag++) begin
        reason = mark_joint(used[i], used[j], lag, 1'b1);
        if (reason != "") env.fail(reason);
      end
    end
  end
  foreach (judged[i]) begin
    foreach (judged[j]) begin
      if (j == i) continue;
      for (int lag = j < i ? 1 : 0; lag <= 4; lag++) begin
        reason = mark_joint(judged[i], judged[j], lag, 1'b0);
        if (reason != "") env.fail(reason);
      end
      if (j < i) continue;
      differ = 0;
      foreach (mark_trace_decision[judged[i]][t])
      if (mark_trace_decision[judged[i]][t] != mark_trace_decision[judged[j]][t]) differ++;
      if (differ == 0)
        env.fail($sformatf("ports %0d and %0d mark in the same cycles", judged[i], judged[j]));
    end
  end
  $display("mark_pairs: %0d ports judged over %0d cycles", judged.size(), Window);
  mark_drain(30000);
endtask

// MARK_K written under traffic: old value before the access, new value from
// two cycles after it
task automatic test_mark_write();
  localparam int Rounds = 9;
  int set[Rounds];
  bit on[Rounds];
  longint first[Rounds];
  longint last[Rounds];
  bit state[MarkSets];
  int earlier[Rounds];
  int later[Rounds];
  int r;
  int round;
  bit expected;
  bit either;
  elh_tb_packet pkt;
  boot_awake();
  mark_need_hooks();
  set_line_rate();
  env.interleave = 1'b1;
  env.gen_ect_permille = 1000;
  env.gen_ce_permille = 0;
  generate_all(1'b1);
  run_cycles(400);
  state = '{0, 0, 0};
  for (int k = 0; k < Rounds; k++) begin
    set[k] = k % MarkSets;
    state[set[k]] = !state[set[k]];
    on[k] = state[set[k]];
    first[k] = mark_now();
    mark_write_k(set[k], mark_k_value(on[k], 0, 0));
    last[k] = mark_now();
    run_cycles(env.rand_range(250, 400));
  end
  generate_all(1'b0);
  wait_quiet(30000);

  // Setting in force at each grant, from the writes of its role set
  earlier = '{default: 0};
  later   = '{default: 0};
  foreach (env.pkts[id]) begin
    pkt = env.pkts[id];
    if (!pkt.done || !pkt.taken[0].data[EctBit] || pkt.taken[0].data[CeBit]) continue;
    r = env.mark_set(pkt.out_port);
    if (r < 0) continue;
    expected = 1'b0;
    either = 1'b0;
    round = -1;
    for (int k = 0; k < Rounds; k++) begin
      if (set[k] != r) continue;
      if (pkt.t_grant < first[k]) begin
        if (round < 0) earlier[k]++;
        break;
      end
      if (pkt.t_grant < last[k] + 2) begin
        either = 1'b1;
        break;
      end
      expected = on[k];
      round = k;
    end
    if (either) continue;
    if (round >= 0) later[round]++;
    if (pkt.marked != expected)
      env.fail($sformatf(
               "packet %0d granted on port %0d in cycle %0d: marked %0d, expected %0d",
               pkt.id,
               pkt.out_port,
               pkt.t_grant,
               pkt.marked,
               expected
               ));
  end
  for (int k = 0; k < Rounds; k++) begin
    $display("mark_write: MARK_K[%0d] %0s in cycles %0d to %0d, %0d headers before, %0d after",
             set[k], on[k] ? "on" : "off", first[k], last[k], earlier[k], later[k]);
    if (later[k] == 0)
      env.fail($sformatf("no ect header granted under write %0d of MARK_K[%0d]", k, set[k]));
  end
  for (int k = 0; k < MarkSets; k++) begin
    if (earlier[k] == 0) env.fail($sformatf("no ect header granted before MARK_K[%0d] changed", k));
  end
endtask

// Headers rebuilt after a double-bit error keep ect and ce
task automatic test_mark_rebuild();
  bit cases[5][3] = '{'{1, 0, 0}, '{1, 0, 1}, '{1, 1, 1}, '{0, 1, 1}, '{0, 0, 1}};
  int locals[$];
  int endpoints[$];
  int src;
  int dst;
  int bank;
  int addr;
  bit ect;
  bit ce;
  bit on;
  elh_tb_packet target;
  boot();
  mark_need_hooks();
  ports_of(RoleLocal, locals);
  ports_of(RoleEndpoint, endpoints);
  foreach (cases[k]) begin
    ect = cases[k][0];
    ce  = cases[k][1];
    on  = cases[k][2];
    src = locals[env.rand_range(0, locals.size()-1)];
    dst = endpoints[env.rand_range(0, endpoints.size()-1)];
    mark_program(0, on, 0, 0, 0);
    env.gen_ect_permille = ect ? 1000 : 0;
    env.gen_ce_permille  = ce ? 1000 : 0;
    held_fault(src, dst, EccDouble, 0, env.rand_range(1, MaxPacketFlits), target, bank, addr);
    wait_quiet(6000);
    if (!target.done || target.out_port != dst)
      env.fail($sformatf("rebuilt header of packet %0d not delivered on port %0d", target.id, dst));
    if (target.ce_out != (ce || (ect && on)))
      env.fail($sformatf(
               "rebuilt header of packet %0d with ect %0d, ce %0d and marking %0d left with ce %0d",
               target.id,
               ect,
               ce,
               on,
               target.ce_out
               ));
  end
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_marking_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "mark_off":     test_mark_off();
    "mark_zero":    test_mark_zero();
    "mark_step":    test_mark_step();
    "mark_starved": test_mark_starved();
    "mark_ramp":    test_mark_ramp();
    "mark_pairs":   test_mark_pairs();
    "mark_write":   test_mark_write();
    "mark_rebuild": test_mark_rebuild();
    default:        found = 1'b0;
  endcase
endtask
