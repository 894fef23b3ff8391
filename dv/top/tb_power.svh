// ============================================================================
// tb_power.svh : port sleep and power management tests
// ============================================================================

// ----------------------------------------------------------------------------
// Power settings
// ----------------------------------------------------------------------------
localparam int PwrIdleOffset = 'h0800;
localparam int PwrWindowOffset = 'h0804;
localparam int PwrShedOffset = 'h0808;
localparam int PwrAwakeOffset = 'h080C;

localparam int PwrIdleReset = 4000;
localparam int PwrWindowReset = 1024;
localparam int PwrShedReset = 1536;
localparam int PwrRestoreReset = 2560;
localparam int PwrAwakeReset = 8;
localparam int PwrMarginReset = 24;

localparam int ZeroLoadMinimal = 18;
localparam int ZeroLoadNonmin = 20;
localparam int WakeSlack = elh_tb_sleep_pkg::WakeSlack;
localparam int LowLoadNum = 1;
localparam int LowLoadDen = 17;

// Consolidation thresholds per global port and window. A global port sends
// about 60 flits a window at 10 % load and about 600 at line rate.
localparam int ShedPerGlobal = 96;
localparam int RestorePerGlobal = 160;


// ----------------------------------------------------------------------------
// Traffic for the power cases
// ----------------------------------------------------------------------------
bit power_gen_on;

// Plain destination of a port, routed by its destination group
function automatic bit plain_dest(int dst, output dest_t dest);
  dest_t choices[$];
  foreach (env.dests[dst][i]) if (!env.dests[dst][i].nonmin) choices.push_back(env.dests[dst][i]);
  if (choices.size() == 0) return 1'b0;
  dest = choices[$urandom%choices.size()];
  return 1'b1;
endfunction

// Transit packets take only global ports that consolidation left awake, as
// the diverting router upstream sheds the same offsets
function automatic bit transit_port(int port);
  return env.role[port] == RoleGlobal && !port_shed(port);
endfunction

function automatic int global_count();
  int count = 0;
  for (int p = 0; p < P; p++) if (env.role[p] == RoleGlobal) count++;
  return count;
endfunction

// Half of the global ports, rounded up
function automatic int awake_limit();
  return (global_count() * PwrAwakeReset + 15) / 16;
endfunction

// Packets toward global ports are unordered at level 0, and those arriving on
// global ports are transit packets at level 1 in their intermediate group
function automatic elh_tb_packet power_packet(int src, int dst, int len);
  dest_t dest;
  int tclass;
  int level;
  logic [DataW-1:0] bits;
  tclass = int'($urandom % 2);
  if (env.role[dst] != RoleGlobal) return env.packet_to(src, dst, len, -1, tclass);
  if (!plain_dest(dst, dest)) return null;
  level = 0;
  if (env.role[src] == RoleGlobal) begin
    level = 1;
    dest.nonmin = 1'b1;
    dest.inter_group = env.own_group;
  end
  bits = env.header_data(dest, tclass);
  bits[HdrOrderedBit] = 1'b0;
  return env.make_packet(src, tclass * 4 + level, bits, len);
endfunction

function automatic void power_generate(int src);
  int dst;
  do
  dst = env.pick_output();
  while (env.role[src] == RoleGlobal && env.role[dst] == RoleGlobal && !transit_port(
      dst
  ));
  void'(power_packet(src, dst, env.rand_range(1, MaxPacketFlits)));
endfunction

always @(posedge clk) begin
  if (env != null && power_gen_on) begin
    for (int p = 0; p < P; p++) begin
      if (env.role[p] != RoleUnused && env.queued_flits(p) < 2 * MaxPacketFlits) power_generate(p);
    end
  end
end

task automatic set_load(int num, int den);
  for (int p = 0; p < P; p++) begin
    env.inject_num[p] = num;
    env.inject_den[p] = den;
    env.ready_num[p]  = ReadyNum;
    env.ready_den[p]  = ReadyDen;
    env.drain_num[p]  = 1;
    env.drain_den[p]  = 1;
  end
endtask

task automatic set_long_cables();
  for (int p = 0; p < P; p++) begin
    env.cable_up[p]   = env.rand_range(20, 170);
    env.cable_down[p] = env.rand_range(20, 170);
  end
endtask

// ----------------------------------------------------------------------------
// Register programming
// ----------------------------------------------------------------------------
task automatic power_program(int idle, int window, int shed_below, int restore_above,
                             int awake_min);
  set_idle(idle);
  reg_write(PwrWindowOffset, 32'(window));
  reg_write(PwrShedOffset, (32'(restore_above) << 16) | 32'(shed_below));
  reg_write(PwrAwakeOffset, (32'(PwrMarginReset) << 8) | 32'(awake_min));
endtask

// The link models check against the shorter idle time while the write is under way
task automatic set_idle(int idle);
  if (idle < elh_tb_sleep_pkg::idle_time) elh_tb_sleep_pkg::idle_time = idle;
  reg_write(PwrIdleOffset, 32'(idle));
  elh_tb_sleep_pkg::idle_time = idle;
endtask

// Dragonfly wiring, with the offset classes from 15 down in the order in which
// consolidation sheds them, so a few windows reach the awake minimum
task automatic power_boot(int idle);
  boot(-1, 0, RoleUnused, 1'b1);
  power_program(idle, PwrWindowReset, ShedPerGlobal * global_count(),
                RestorePerGlobal * global_count(), awake_limit());
  print_role_plan();
endtask

// Offset class of a global port, as consolidation computes it
function automatic int port_class(int port);
  return ((env.far_group[port] - env.own_group - 1 + NumGroups) % NumGroups) % GlobalSlots;
endfunction

function automatic void print_role_plan();
  int members[GlobalSlots];
  string text;
  foreach (members[k]) members[k] = 0;
  for (int p = 0; p < P; p++) begin
    if (env.role[p] != RoleGlobal) continue;
    members[port_class(p)]++;
    $display("MEASURE global_port %0d far_group %0d class %0d", p, env.far_group[p], port_class(p));
  end
  text = "";
  for (int k = GlobalSlots - 1; k >= 0; k--) text = {text, $sformatf(" %0d", members[k])};
  $display("MEASURE global_ports_per_class 15 down to 0:%s, own group %0d", text, env.own_group);
endfunction

// Packets delivered on shed ports since a cycle, by the way they got there
function automatic void print_shed_traffic(longint since);
  int minimal[P];
  int diverted[P];
  int committed[P];
  elh_tb_packet pkt;
  for (int p = 0; p < P; p++) begin
    minimal[p]   = 0;
    diverted[p]  = 0;
    committed[p] = 0;
  end
  foreach (env.pkts[id]) begin
    pkt = env.pkts[id];
    if (!pkt.delivered_head || pkt.t_out / ClkPeriod < since) continue;
    if (pkt.diverted) diverted[pkt.out_port]++;
    else minimal[pkt.out_port]++;
    if (pkt.in_vc % NumLevels != 0 || pkt.taken[0].data[HdrOrderedBit] ||
        env.role[pkt.src] == RoleGlobal)
      committed[pkt.out_port]++;
  end
  $display("MEASURE classes_shed %0d", classes_shed());
  for (int p = 0; p < P; p++) begin
    if (env.role[p] != RoleGlobal) continue;
    $display(
        "MEASURE global_port %0d class %0d shed %0d packets minimal %0d diverted %0d committed %0d",
        p, port_class(p), port_shed(p), minimal[p], diverted[p], committed[p]);
  end
endfunction

// ----------------------------------------------------------------------------
// Pin monitor for the measurement window
// ----------------------------------------------------------------------------
bit     power_window_on;
longint power_window_cycles;
longint power_flits_in;
longint power_flits_out;
longint power_global_awake;
int     power_global_awake_max;
longint power_bank_off;
longint power_bank_total;
longint power_row_off;
longint power_row_total;

task automatic power_window_clear();
  power_window_cycles    = 0;
  power_flits_in         = 0;
  power_flits_out        = 0;
  power_global_awake     = 0;
  power_global_awake_max = 0;
  power_bank_off         = 0;
  power_bank_total       = 0;
  power_row_off          = 0;
  power_row_total        = 0;
endtask

always @(posedge clk) begin
  int awake;
  if (env != null && power_window_on) begin
    power_window_cycles++;
    awake = 0;
    for (int p = 0; p < P; p++) begin
      if (in_valid[p] && in_ready[p]) power_flits_in++;
      if (out_valid[p] && out_ready[p]) power_flits_out++;
      if (env.role[p] == RoleGlobal && !out_sleep_ack[p]) awake++;
    end
    power_global_awake += longint'(awake);
    if (awake > power_global_awake_max) power_global_awake_max = awake;
  end
end

// Input-buffer banks and row-buffer clock enables through the power state signals
`ifndef ELH_TB_NO_PEEK
always @(posedge clk) begin
  if (env != null && power_window_on) begin
    for (int p = 0; p < P; p++) begin
      for (int b = 0; b < NumBanks; b++) if (!u_dut.bank_awake[p][b]) power_bank_off++;
    end
    power_bank_total += longint'(P * NumBanks);
    for (int r = 0; r < T; r++) begin
      for (int c = 0; c < T; c++) begin
        for (int i = 0; i < T; i++) if (!u_dut.rowbuf_clk_en[r][c][i]) power_row_off++;
      end
    end
    power_row_total += longint'(T * T * T);
  end
end

function automatic bit port_shed(int port);
  return u_dut.port_shed[port];
endfunction

// Restores seen by the link models, as the fall of a port's shed bit
bit power_shed_seen[P];

always @(posedge clk) begin
  for (int p = 0; p < P; p++) begin
    if (power_shed_seen[p] && !u_dut.port_shed[p])
      elh_tb_sleep_pkg::restore_cycle[p] = $time / ClkPeriod;
    power_shed_seen[p] = u_dut.port_shed[p];
  end
end

function automatic int classes_shed();
  int count = 0;
  for (int k = 0; k < GlobalSlots; k++) if (!u_dut.class_awake[k]) count++;
  return count;
endfunction
`else
function automatic bit port_shed(int port);
  return 1'b0;
endfunction

function automatic int classes_shed();
  return GlobalSlots;
endfunction
`endif

// ----------------------------------------------------------------------------
// Buffer clock gates
// ----------------------------------------------------------------------------
localparam int PwrClockOffset = 'h0810;

typedef enum int {
  GateUnchecked,
  GateFollow,
  GateForced
} gate_check_e;

gate_check_e gate_check;
longint      gate_samples;
longint      gate_off;
longint      gate_errors;
string       gate_first_error;

`ifndef ELH_TB_NO_PEEK
// The enables are read at the clock-gate instances, because the clock
// enables among the power state signals show activity only
logic row_gate_en[T][T] [T];
logic col_gate_en[P][T];

for (genvar r = 0; r < T; r++) begin : g_gate_row
  for (genvar c = 0; c < T; c++) begin : g_gate_col
    for (genvar i = 0; i < T; i++) begin : g_gate_in
      assign row_gate_en[r][c][i] = u_dut.g_row[r].g_col[c].u_sub.g_rowbuf[i].u_buf.u_clk_gate.en_i;
    end
  end
end

for (genvar p = 0; p < P; p++) begin : g_gate_port
  for (genvar r = 0; r < T; r++) begin : g_gate_src
    assign col_gate_en[p][r] = u_dut.g_port[p].u_col.g_buf[r].u_buf.u_clk_gate.en_i;
  end
end

function automatic void gate_compare(string name, logic actual, logic activity);
  logic expected;
  expected = gate_check == GateForced ? 1'b1 : activity;
  gate_samples++;
  if (actual !== 1'b1) gate_off++;
  if (actual !== expected) begin
    if (gate_errors == 0)
      gate_first_error = $sformatf(
          "%s gate enable %b at cycle %0d, activity %b, expected %b",
          name,
          actual,
          $time / ClkPeriod,
          activity,
          expected
      );
    gate_errors++;
  end
endfunction

always @(posedge clk) begin
  if (env != null && gate_check != GateUnchecked) begin
    for (int r = 0; r < T; r++) begin
      for (int c = 0; c < T; c++) begin
        for (int i = 0; i < T; i++) begin
          gate_compare($sformatf("row buffer %0d.%0d.%0d", r, c, i), row_gate_en[r][c][i],
                       u_dut.rowbuf_clk_en[r][c][i]);
        end
      end
    end
    for (int p = 0; p < P; p++) begin
      for (int r = 0; r < T; r++) begin
        gate_compare($sformatf("column buffer %0d.%0d", p, r), col_gate_en[p][r],
                     u_dut.colbuf_clk_en[p][r]);
      end
    end
  end
end
`endif

// Gate enables are checked from gate_start to gate_finish
task automatic gate_start(gate_check_e mode);
  gate_samples = 0;
  gate_off     = 0;
  gate_errors  = 0;
  gate_check   = mode;
endtask

task automatic gate_finish(string phase, output longint off);
  gate_check = GateUnchecked;
  off        = gate_off;
  $display("gate phase %s: %0d samples, %0d enables low, %0d mismatches", phase, gate_samples,
           gate_off, gate_errors);
  if (gate_samples == 0) env.fail($sformatf("%s: no clock-gate enable sampled", phase));
  if (gate_errors != 0)
    env.fail($sformatf("%s: %0d mismatches, first %s", phase, gate_errors, gate_first_error));
endtask

// ----------------------------------------------------------------------------
// Wake waits
// ----------------------------------------------------------------------------
// Every delivered packet whose port was not awake between its head going in
// and its head going out waits at most the port's wake time plus the slack,
// beyond the zero-load latency.
task automatic check_wake_waits(input int min_woken, output int woken, output int worst);
  int latency;
  int wait_cycles;
  int wake;
  int zero;
  longint first;
  longint last;
  route_t r;
  elh_tb_packet pkt;
  elh_tb_packet late;
  elh_tb_packet slowest;
  int late_bound;
  int late_wait;
  int late_zero;
  woken   = 0;
  worst   = 0;
  late    = null;
  slowest = null;
  foreach (env.pkts[id]) begin
    pkt = env.pkts[id];
    if (!pkt.delivered_head) continue;
    first = pkt.t_in / ClkPeriod;
    last  = pkt.t_out / ClkPeriod;
    wake  = elh_tb_sleep_pkg::span_overlap(pkt.out_port, first, last);
    if (wake < 0) continue;
    r = env.route(pkt.version, pkt.in_vc, pkt.taken[0].data);
    zero = r.port == pkt.out_port ? ZeroLoadMinimal : ZeroLoadNonmin;
    latency = int'(last - first);
    wait_cycles = latency - zero;
    woken++;
    if (slowest == null || wait_cycles > worst) begin
      worst   = wait_cycles;
      slowest = pkt;
    end
    if (wait_cycles > wake + WakeSlack && late == null) begin
      late = pkt;
      late_bound = wake + WakeSlack;
      late_wait = wait_cycles;
      late_zero = zero;
    end
  end
  $display("MEASURE woken_packets %0d", woken);
  $display("MEASURE wake_wait_worst_cycles %0d", worst);
  if (slowest != null)
    $display(
        "MEASURE wake_wait_worst packet %0d to port %0d, in at cycle %0d, %s",
        slowest.id,
        slowest.out_port,
        slowest.t_in / ClkPeriod,
        elh_tb_sleep_pkg::span_text(
            slowest.out_port, slowest.t_in / ClkPeriod, slowest.t_out / ClkPeriod
        )
    );
  if (late != null) begin
    env.fail($sformatf(
             "packet %0d from port %0d vc %0d to sleeping port %0d: in at cycle %0d, head out at cycle %0d, wait %0d cycles beyond zero load %0d, bound W + %0d = %0d (%s)",
             late.id,
             late.src,
             late.in_vc,
             late.out_port,
             late.t_in / ClkPeriod,
             late.t_out / ClkPeriod,
             late_wait,
             late_zero,
             WakeSlack,
             late_bound,
             elh_tb_sleep_pkg::span_text(
                 late.out_port, late.t_in / ClkPeriod, late.t_out / ClkPeriod
             )
             ));
  end
  if (woken < min_woken) begin
    env.fail($sformatf(
             "%0d packets met a port that was not awake, at least %0d expected", woken, min_woken));
  end
endtask

// ----------------------------------------------------------------------------
// Sleep waits
// ----------------------------------------------------------------------------
task automatic wait_asleep(int port, int limit);
  int waited;
  waited = 0;
  while (!out_sleep_ack[port]) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      env.fail($sformatf(
               "port %0d not asleep %0d cycles after the wait began (requests %0d, last flit at cycle %0d)",
               port,
               limit,
               elh_tb_sleep_pkg::req_rises[port],
               elh_tb_sleep_pkg::last_flit_cycle[port]
               ));
    end
  end
endtask

task automatic wait_request(int port, int limit);
  int waited;
  waited = 0;
  while (!out_sleep_req[port]) begin
    @(posedge clk);
    waited++;
    if (waited > limit)
      env.fail($sformatf("port %0d raised no sleep request within %0d cycles", port, limit));
  end
endtask

function automatic int used_port(role_e role, int skip = -1);
  int ports[$];
  for (int p = 0; p < P; p++) if (env.role[p] == role && p != skip) ports.push_back(p);
  return ports[$urandom%ports.size()];
endfunction

function automatic void print_sleep_counts();
  for (int p = 0; p < P; p++) begin
    $display(
        "MEASURE port %0d %s E %0d W %0d requests %0d sleeps %0d withdrawals %0d asleep_cycles %0d",
        p, role_name(env.role[p]), elh_tb_sleep_pkg::entry_time[p], elh_tb_sleep_pkg::wake_time[p],
        elh_tb_sleep_pkg::req_rises[p], elh_tb_sleep_pkg::ack_rises[p],
        elh_tb_sleep_pkg::withdrawals[p], elh_tb_sleep_pkg::asleep_cycles[p]);
  end
endfunction

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Reset values and write-back of the power registers
task automatic test_power_regs();
  logic [31:0] value;
  boot();
  reg_expect(PwrIdleOffset, 32'(PwrIdleReset), "PWR_IDLE");
  reg_expect(PwrWindowOffset, 32'(PwrWindowReset), "PWR_WINDOW");
  reg_expect(PwrShedOffset, (32'(PwrRestoreReset) << 16) | 32'(PwrShedReset), "PWR_SHED");
  reg_expect(PwrAwakeOffset, (32'(PwrMarginReset) << 8) | 32'(PwrAwakeReset), "PWR_AWAKE");
  value = 32'(env.rand_range(100, 65535));
  set_idle(int'(value));
  reg_expect(PwrIdleOffset, value, "PWR_IDLE");
  set_idle(PwrIdleReset);
endtask

// Every used port drains and sleeps after the programmed idle time, and wakes for a packet
task automatic test_idle_sleep();
  int sources[$];
  int woken;
  int worst;
  int dst;
  power_boot(PwrIdleReset);
  elh_tb_sleep_pkg::idle_check = 1'b1;
  set_load(ReadyNum, ReadyDen);
  set_long_cables();
  for (int p = 0; p < P; p++) if (env.role[p] != RoleUnused) sources.push_back(p);
  foreach (sources[i]) begin
    void'(power_packet(sources[i], sources[(i+1)%sources.size()], env.rand_range(1, 9)));
  end
  wait_quiet(4000);
  foreach (sources[i])
    wait_asleep(sources[i], PwrIdleReset + WakeSlack + elh_tb_sleep_pkg::EntryMax + 400);

  // Wake every port with one packet, then let it sleep again
  foreach (sources[i]) begin
    dst = sources[i];
    void'(power_packet(sources[(i+3)%sources.size()], dst, env.rand_range(1, 9)));
  end
  wait_quiet(4000);
  check_wake_waits(sources.size(), woken, worst);
  foreach (sources[i])
    wait_asleep(sources[i], PwrIdleReset + WakeSlack + elh_tb_sleep_pkg::EntryMax + 400);
  elh_tb_sleep_pkg::idle_check = 1'b0;
  print_sleep_counts();
endtask

// A header for a port arrives in the cycle its sleep request rises, and one cycle later
task automatic test_sleep_race();
  localparam int Idle = 300;
  int targets[$];
  int src;
  int dst;
  int lag;
  int rise_delay;
  int offset;
  int seen;
  bit reached[2];
  longint push_cycle;
  longint aim;
  longint last_flit;
  elh_tb_packet pkt;
  int woken;
  int worst;
  power_boot(Idle);
  set_load(ReadyNum, ReadyDen);
  targets.push_back(used_port(RoleEndpoint));
  targets.push_back(used_port(RoleLocal));
  targets.push_back(used_port(RoleGlobal));
  foreach (targets[i]) elh_tb_sleep_pkg::entry_time[targets[i]] = elh_tb_sleep_pkg::EntryMax;
  elh_tb_sleep_pkg::times_fixed = 1'b1;

  foreach (targets[t]) begin
    dst = targets[t];
    src = used_port(RoleLocal, dst);
    reached = '{1'b0, 1'b0};

    // Ingress lag of the source link and the request delay after a flit
    @(posedge clk);
    push_cycle = $time / ClkPeriod;
    pkt = power_packet(src, dst, 1);
    wait_done(pkt, 1000);
    lag = int'(pkt.t_in / ClkPeriod - push_cycle);
    last_flit = elh_tb_sleep_pkg::last_flit_cycle[dst];
    wait_request(dst, Idle + 400);
    @(posedge clk);
    rise_delay = int'(elh_tb_sleep_pkg::req_rise_cycle[dst] - last_flit);
    $display("race port %0d from %0d: ingress lag %0d, request %0d cycles after the last flit",
             dst, src, lag, rise_delay);
    wait_quiet(Idle + 1000);

    for (int attempt = 0; attempt < 8 && !(reached[0] && reached[1]); attempt++) begin
      offset = reached[0] ? 1 : 0;
      pkt = power_packet(src, dst, 1);
      wait_done(pkt, 2000);
      last_flit = elh_tb_sleep_pkg::last_flit_cycle[dst];
      aim = last_flit + longint'(rise_delay) + longint'(offset) - longint'(lag);
      while ($time / ClkPeriod < aim) @(posedge clk);
      pkt = power_packet(src, dst, env.rand_range(1, 9));
      wait_done(pkt, 2000);
      seen = int'(pkt.t_in / ClkPeriod - elh_tb_sleep_pkg::req_rise_cycle[dst]);
      $display("race port %0d: header in %0d cycles after the request rose, aimed at %0d", dst,
               seen, offset);
      if (seen == 0 || seen == 1) reached[seen] = 1'b1;
      wait_quiet(Idle + 1000);
    end
    if (!reached[0] || !reached[1]) begin
      env.fail($sformatf("port %0d: header never met the request rise at offsets 0 and 1", dst));
    end
  end
  check_wake_waits(2 * targets.size(), woken, worst);
  print_sleep_counts();
endtask

// A header arrives during sleep entry with the entry time at its maximum
task automatic test_wake_in_entry();
  localparam int Idle = 300;
  int offsets[12];
  int dst;
  int src;
  int woken;
  int worst;
  int latency;
  elh_tb_packet pkt;
  power_boot(Idle);
  set_load(ReadyNum, ReadyDen);
  elh_tb_sleep_pkg::times_fixed = 1'b1;
  // Offsets 2 to 11 walk the header toward the cycle of the acknowledge, so
  // that one withdrawal meets it.
  offsets[0] = 1;
  offsets[1] = elh_tb_sleep_pkg::EntryMax / 2;
  for (int k = 2; k < 12; k++) offsets[k] = elh_tb_sleep_pkg::EntryMax - 2 * k;
  for (int round = 0; round < 12; round++) begin
    dst = used_port(round % 3 == 0 ? RoleEndpoint : round % 3 == 1 ? RoleLocal : RoleGlobal);
    src = used_port(RoleLocal, dst);
    elh_tb_sleep_pkg::entry_time[dst] = elh_tb_sleep_pkg::EntryMax;
    elh_tb_sleep_pkg::wake_time[dst] = env.rand_range(100, elh_tb_sleep_pkg::WakeMax);
    wait_quiet(200);
    pkt = power_packet(src, dst, 1);
    wait_done(pkt, 4000);
    wait_request(dst, Idle + 400);
    repeat (offsets[round]) @(posedge clk);
    if (out_sleep_ack[dst]) env.fail($sformatf("port %0d asleep before its entry time", dst));
    pkt = power_packet(src, dst, env.rand_range(1, 9));
    wait_done(pkt, 4000);
    latency = int'((pkt.t_out - pkt.t_in) / ClkPeriod);
    $display("MEASURE entry_wake port %0d offset %0d E %0d W %0d latency %0d", dst, offsets[round],
             elh_tb_sleep_pkg::entry_time[dst], elh_tb_sleep_pkg::wake_time[dst], latency);
  end
  wait_quiet(4000);
  check_wake_waits(12, woken, worst);
endtask

// Two sleeping ports of one tile column, three ordered nine-flit packets on one input VC
task automatic test_column_wake();
  localparam int Idle = 300;
  int first_port;
  int second_port;
  int src;
  int level;
  int tclass;
  int wake;
  int wait_cycles;
  dest_t dest;
  logic [DataW-1:0] bits;
  elh_tb_packet pkts[3];
  bit found;
  power_boot(Idle);
  set_load(ReadyNum, ReadyDen);
  found = 1'b0;
  for (int c = 0; c < T && !found; c++) begin
    first_port  = -1;
    second_port = -1;
    for (int j = 0; j < T; j++) begin
      if (env.role[j*T+c] == RoleUnused || env.dests[j*T+c].size() == 0) continue;
      if (first_port < 0) first_port = j * T + c;
      else if (second_port < 0) second_port = j * T + c;
    end
    found = second_port >= 0;
  end
  if (!found) env.fail("no tile column with two used ports");
  do src = used_port(RoleLocal); while (src == first_port || src == second_port);
  wake = env.rand_range(150, elh_tb_sleep_pkg::WakeMax);
  elh_tb_sleep_pkg::times_fixed = 1'b1;
  elh_tb_sleep_pkg::wake_time[first_port] = wake;
  elh_tb_sleep_pkg::wake_time[second_port] = wake;
  $display("column case: ports %0d and %0d, source %0d, W %0d", first_port, second_port, src, wake);
  for (int round = 0; round < 3; round++) begin
    wait_asleep(first_port, Idle + 1000);
    wait_asleep(second_port, Idle + 1000);
    tclass = round % 2;
    level  = 0;
    for (int i = 0; i < 3; i++) begin
      if (!plain_dest(i < 2 ? first_port : second_port, dest))
        env.fail("no plain destination for the column case");
      bits = env.header_data(dest, tclass);
      bits[HdrOrderedBit] = 1'b1;
      pkts[i] = env.make_packet(src, tclass * 4 + level, bits, MaxPacketFlits);
    end
    wait_done(pkts[2], 4000);
    wait_cycles = int'((pkts[2].t_out - pkts[2].t_in) / ClkPeriod) - ZeroLoadMinimal;
    $display("MEASURE column_wake_wait_cycles %0d bound %0d", wait_cycles, wake + WakeSlack);
    if (wait_cycles > wake + WakeSlack) begin
      env.fail($sformatf(
               "packet %0d to port %0d behind two packets to port %0d: in at cycle %0d, head out at cycle %0d, wait %0d, bound %0d",
               pkts[2].id,
               second_port,
               first_port,
               pkts[2].t_in / ClkPeriod,
               pkts[2].t_out / ClkPeriod,
               wait_cycles,
               wake + WakeSlack
               ));
    end
    wait_quiet(2000);
  end
endtask

// Load steps from 10 % to line rate: shed global ports are restored and awake
task automatic test_load_step();
  int globals [$];
  int asleep  [$];
  int bound;
  int waited;
  int pending;
  power_boot(PwrIdleReset);
  set_load(LowLoadNum, LowLoadDen);
  set_long_cables();
  ports_of(RoleGlobal, globals);
  power_gen_on = 1'b1;
  waited = 0;
  while (asleep.size() < globals.size() - awake_limit() && waited < 30000) begin
    run_cycles(100);
    waited += 100;
    asleep.delete();
    foreach (globals[i]) if (out_sleep_ack[globals[i]]) asleep.push_back(globals[i]);
  end
  $display("MEASURE step_shed_ports %0d of %0d after %0d cycles", asleep.size(), globals.size(),
           waited);
  if (asleep.size() == 0) env.fail("no global port was shed and asleep at 10 % load");

  // Step to line rate
  set_load(ReadyNum, ReadyDen);
  // One window to see the load, one for the window under way, then a class a window
  bound  = (classes_shed() + 2) * PwrWindowReset + elh_tb_sleep_pkg::WakeMax + WakeSlack;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    pending = 0;
    foreach (asleep[i]) if (out_sleep_req[asleep[i]] || out_sleep_ack[asleep[i]]) pending++;
  end while (pending > 0 && waited <= bound);
  $display("MEASURE step_restore_cycles %0d bound %0d", waited, bound);
  if (pending > 0) begin
    foreach (asleep[i]) begin
      if (out_sleep_req[asleep[i]] || out_sleep_ack[asleep[i]]) begin
        env.fail($sformatf(
                 "global port %0d still not awake %0d cycles after the step to line rate (request %0d acknowledge %0d, W %0d)",
                 asleep[i],
                 bound,
                 out_sleep_req[asleep[i]],
                 out_sleep_ack[asleep[i]],
                 elh_tb_sleep_pkg::wake_time[asleep[i]]
                 ));
      end
    end
  end
  run_cycles(2000);
  power_gen_on = 1'b0;
  wait_quiet(60000);
endtask

// Use case 3: 10 % uniform load with transit traffic on global ports
task automatic test_low_load(int cycles);
  localparam int Warmup = 16000;
  real offered;
  real accepted;
  real taken;
  real bank_off;
  real row_off;
  real awake;
  int slept;
  longint start;
  watchdog_cycles = longint'(cycles) + 200000;
  power_boot(PwrIdleReset);
  set_load(LowLoadNum, LowLoadDen);
  set_long_cables();

  // A fabric at 10 % load reports its own backlog, not random hints
  env.far_hint = 1'b1;
  elh_tb_sleep_pkg::idle_check = 1'b1;
  power_gen_on = 1'b1;
  run_cycles(Warmup);
  power_window_clear();
  power_window_on = 1'b1;
  start = $time / ClkPeriod;
  run_cycles(cycles);
  power_window_on = 1'b0;
  power_gen_on = 1'b0;
  print_shed_traffic(start);

  // Figures
  offered = real'(env.active_count()) * real'(cycles) * real'(LowLoadNum) / real'(LowLoadDen);
  taken = 100.0 * real'(power_flits_in) / offered;
  accepted = 100.0 * real'(power_flits_out) / offered;
  awake = real'(power_global_awake) / real'(power_window_cycles);
  bank_off = power_bank_total > 0 ? 100.0 * real'(power_bank_off) / real'(power_bank_total) : 0.0;
  row_off = power_row_total > 0 ? 100.0 * real'(power_row_off) / real'(power_row_total) : 0.0;
  slept = 0;
  for (int p = 0; p < P; p++) if (elh_tb_sleep_pkg::ack_rises[p] > 0) slept++;
  $display("MEASURE low_load_window_cycles %0d", power_window_cycles);
  $display("MEASURE low_load_offered_flits %0.0f taken_percent %0.2f accepted_percent %0.2f",
           offered, taken, accepted);
  $display("MEASURE low_load_global_awake_mean %0.2f max %0d of %0d, limit %0d", awake,
           power_global_awake_max, global_count(), awake_limit());
  $display("MEASURE low_load_bank_shutdown_percent %0.2f", bank_off);
  $display("MEASURE low_load_row_enable_off_percent %0.2f", row_off);
  $display("MEASURE low_load_ports_slept %0d", slept);
  print_sleep_counts();
  wait_quiet(60000);
  elh_tb_sleep_pkg::idle_check = 1'b0;

  // Checks
  if (taken < 99.0 || accepted < 99.0) begin
    env.fail(
        $sformatf(
        "accepted %0.2f%% and taken %0.2f%% of the offered %0.0f flits", accepted, taken, offered));
  end
  if (awake > real'(awake_limit())) begin
    env.fail($sformatf(
             "%0.2f of %0d global ports awake on average, at most %0d allowed",
             awake,
             global_count(),
             awake_limit()
             ));
  end
  if (bank_off < 60.0)
    env.fail($sformatf("input-buffer bank-cycles in shutdown %0.2f%%, at least 60%%", bank_off));
  if (row_off < 50.0)
    env.fail($sformatf("row-buffer clock enables off %0.2f%%, at least 50%%", row_off));
endtask

// Shed count that the consolidation rule gives for the global ports' classes
function automatic int expected_shed(int awake_min);
  int members[GlobalSlots];
  int unshed;
  int count;
  foreach (members[k]) members[k] = 0;
  unshed = 0;
  for (int p = 0; p < P; p++) begin
    if (env.role[p] != RoleGlobal) continue;
    members[port_class(p)]++;
    unshed++;
  end
  count = 0;
  for (int k = GlobalSlots - 1; k >= 0; k--) begin
    if (unshed - members[k] < awake_min) break;
    unshed -= members[k];
    count++;
  end
  return count;
endfunction

task automatic set_port_class(int port, int class_index);
  env.far_group[port] = (env.own_group + 1 + class_index) % NumGroups;
  reg_write(reg_addr(RegPortFar, port), 32'(env.far_group[port]) << fld(FldFarGroup));
endtask

task automatic check_shed(string plan, int awake_min);
  int expected;
  int unshed;
  int port_class_now;
  bit shed_now;
  expected = expected_shed(awake_min);
  unshed   = 0;
  for (int p = 0; p < P; p++) begin
    if (env.role[p] != RoleGlobal) continue;
    port_class_now = port_class(p);
    shed_now = port_shed(p);
    if (!shed_now) unshed++;
    if (shed_now != (port_class_now >= GlobalSlots - expected)) begin
      env.fail($sformatf(
               "%s: port %0d of class %0d has shed %0d with %0d classes shed",
               plan,
               p,
               port_class_now,
               shed_now,
               expected
               ));
    end
  end
  $display("MEASURE shed_classes %s: %0d classes shed, expected %0d, %0d global ports unshed",
           plan, classes_shed(), expected, unshed);
  if (classes_shed() != expected)
    env.fail($sformatf("%s: %0d classes shed, expected %0d", plan, classes_shed(), expected));
endtask

// Two global ports in one offset class hold the shed count above the minimum
// until the class is split
task automatic test_shed_classes();
  localparam int Window = 64;
  localparam int Settle = 24 * Window;
  int globals[$];
  int awake_min;
  boot(-1, 0, RoleGlobal);
  ports_of(RoleGlobal, globals);
  if (globals.size() < 4) env.fail("fewer than four global ports");
  awake_min = (globals.size() + 1) / 2;

  // Classes 15, 14, 14, 13, then one a port further down
  foreach (globals[i]) begin
    set_port_class(globals[i], i < 2 ? GlobalSlots - 1 - i : GlobalSlots - i);
  end
  power_program(PwrIdleReset, Window, 1, 65535, awake_min);
  print_role_plan();
  run_cycles(Settle);
  check_shed("colliding", awake_min);

  // Split the class and the shedding goes on to the minimum
  set_port_class(globals[2], GlobalSlots - 1 - globals.size());
  print_role_plan();
  run_cycles(Settle);
  check_shed("distinct", awake_min);
endtask

// Use case 4: random wake times, bursts separated by idle gaps
task automatic test_wake_random(int cycles);
  localparam int Idle = 400;
  int woken;
  int worst;
  int phase;
  watchdog_cycles = longint'(cycles) + 100000;
  power_boot(Idle);
  set_load(ReadyNum / 2, ReadyDen);
  set_long_cables();
  elh_tb_sleep_pkg::idle_check = 1'b1;
  phase = 0;
  while (phase < cycles) begin
    for (int p = 0; p < P; p++) begin
      if (env.role[p] != RoleUnused && $urandom % 4 == 0) begin
        repeat (env.rand_range(1, 3))
            void'(power_packet(p, env.pick_output(), env.rand_range(1, MaxPacketFlits)));
      end
    end
    run_cycles(env.rand_range(50, 3 * Idle));
    phase += 3 * Idle / 2;
  end
  wait_quiet(60000);
  elh_tb_sleep_pkg::idle_check = 1'b0;
  check_wake_waits(20, woken, worst);
  print_sleep_counts();
endtask

// PWR_CLOCK holds every row and column buffer clock on under traffic and when
// idle, and clearing it returns the enables to the buffers' activity
task automatic test_clock_force();
  localparam int Phase = 3000;
  longint off;
  longint delivered;
  boot();
  env.interleave = 1'b1;
  reg_expect(PwrClockOffset, 32'h0, "PWR_CLOCK at reset");
  set_load(ReadyNum / 2, ReadyDen);
  generate_all(1'b1);
  run_cycles(500);
  gate_start(GateFollow);
  run_cycles(Phase);
  gate_finish("traffic, override clear", off);
  if (off == 0) env.fail("no buffer clock was gated under half-rate traffic");

  // Set under traffic, reserved bits ignored, held through the drain
  reg_write(PwrClockOffset, 32'hFFFF_FFFF);
  gate_start(GateForced);
  reg_expect(PwrClockOffset, 32'h1, "PWR_CLOCK after a write of all ones");
  run_cycles(Phase);
  generate_all(1'b0);
  wait_quiet(60000);
  run_cycles(200);
  gate_finish("traffic and idle, override set", off);
  if (off != 0) env.fail($sformatf("%0d clock-gate enables low under the override", off));

  // Clear under traffic
  delivered = env.flits_out;
  generate_all(1'b1);
  run_cycles(500);
  reg_write(PwrClockOffset, 32'h0);
  gate_start(GateFollow);
  reg_expect(PwrClockOffset, 32'h0, "PWR_CLOCK after clearing");
  run_cycles(Phase);
  gate_finish("traffic, override cleared", off);
  if (off == 0) env.fail("no buffer clock was gated after the override was cleared");
  generate_all(1'b0);
  wait_quiet(60000);
  gate_start(GateFollow);
  run_cycles(200);
  gate_finish("idle, override cleared", off);
  if (off != gate_samples)
    env.fail($sformatf("%0d clock-gate enables high while idle", gate_samples - off));
  if (env.flits_out - delivered < longint'(Phase))
    env.fail($sformatf(
             "only %0d flits delivered after the override was cleared", env.flits_out - delivered));
endtask

// A build without port sleep never raises a request, even when idle
task automatic test_no_sleep();
  logic [31:0] data;
  boot();
  reg_read(reg_addr(RegBuild), data);
  if (data[fld(FldBuildSleep)] !== 1'b0) env.fail($sformatf("BUILD %08h reports port sleep", data));
  set_load(ReadyNum, ReadyDen);
  for (int round = 0; round < 3; round++) begin
    for (int p = 0; p < P; p++) begin
      if (env.role[p] != RoleUnused) void'(power_packet(p, env.pick_output(), 4));
    end
    wait_quiet(4000);
    run_cycles(PwrIdleReset + 500);
  end
  for (int p = 0; p < P; p++) begin
    if (elh_tb_sleep_pkg::req_rises[p] != 0)
      env.fail($sformatf(
               "port %0d raised out_sleep_req %0d times", p, elh_tb_sleep_pkg::req_rises[p]));
  end
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_power_test(string name);
  int cycles;
  if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
  case (name)
    "power_regs":    test_power_regs();
    "idle_sleep":    test_idle_sleep();
    "sleep_race":    test_sleep_race();
    "wake_in_entry": test_wake_in_entry();
    "column_wake":   test_column_wake();
    "load_step":     test_load_step();
    "low_load":      test_low_load(cycles);
    "shed_classes":  test_shed_classes();
    "wake_random":   test_wake_random(cycles);
    "no_sleep":      test_no_sleep();
    "clock_force":   test_clock_force();
    default:         env.fail($sformatf("unknown test %s", name));
  endcase
endtask
