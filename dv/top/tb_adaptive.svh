// ============================================================================
// tb_adaptive.svh : adaptive cost rule and congestion tests
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int AdaptWeight = 2;
localparam int AdaptDivert = 1;
localparam int AdaptReturn = 2;
localparam int AdaptWake = 6;
localparam int BacklogStep = 32;
localparam int BacklogMax = 15;

localparam int ShortCable = 4;
localparam int CostIdle = 400;
localparam int TrickleGap = 100;
localparam int CostProbes = 10;
localparam int HintSettle = 16;
localparam int AsleepLimit = 4000;
localparam int ProbeLimit = 2000;

localparam int HotOrderedPct = 1;
localparam int CongestionWarmup = 6000;
localparam int CongestionWindow = 6000;

localparam int RestoreProbes = 80;
localparam int RestoreGap = 24;
localparam int ChoiceStage = 3;
localparam int RestoreDelay = 4;
localparam int StatusMargin = 8;

// ----------------------------------------------------------------------------
// Cost model of the specification
// ----------------------------------------------------------------------------
// Backlog field from far credits in use, the cable allowance and the queue B
function automatic int model_backlog(int used, int allowance, int queue);
  int steps;
  steps = ((used > allowance ? used - allowance : 0) + queue) / BacklogStep;
  return steps > BacklogMax ? BacklogMax : steps;
endfunction

function automatic int model_queue(int backlog, int hint);
  return backlog + AdaptWeight * hint;
endfunction

// A port not awake or shed pays the wake once, on either side
function automatic int model_minimal_cost(int queue, bit down);
  return queue + (down ? AdaptWake : 0);
endfunction

function automatic int model_candidate_cost(int queue, bit down);
  return 2 * queue + (down ? AdaptWake : 0);
endfunction

// The hold rule applies only to an awake, unshed minimal port
function automatic bit model_diverts(int minimal, int candidate, bit hold, int queue, bit down);
  if (minimal > candidate + AdaptDivert) return 1'b1;
  return hold && !down && queue >= AdaptReturn && minimal >= candidate;
endfunction

function automatic bit model_restore_request(int minimal);
  return minimal > AdaptWake + AdaptDivert;
endfunction

function automatic int onward_class(int inter, int dest_group);
  return ((dest_group - inter - 1 + 2 * NumGroups) % NumGroups) % GlobalSlots;
endfunction

// ----------------------------------------------------------------------------
// Power state through the test hooks
// ----------------------------------------------------------------------------
`ifndef ELH_TB_NO_PEEK
function automatic bit class_up(int k);
  return u_dut.class_awake[k];
endfunction

function automatic bit lane_awake(int port);
  return u_dut.port_sleep[port] == SleepAwake;
endfunction
`else
function automatic bit class_up(int k);
  return 1'b1;
endfunction

function automatic bit lane_awake(int port);
  return 1'b1;
endfunction
`endif

// ----------------------------------------------------------------------------
// Setup
// ----------------------------------------------------------------------------
task automatic adapt_program();
  reg_write(reg_addr(RegAdapt), (32'(AdaptWeight) << fld(FldHintWeight)) | (32'(AdaptDivert) << fld(
            FldDivert)) | (32'(AdaptReturn) << fld(FldReturn)) | (32'(AdaptWake) << fld(FldWakeCost
            )));
endtask

task automatic set_allowance(int port, int allowance);
  env.allowance[port] = allowance;
  reg_write(reg_addr(RegPortCfg, port), (32'(env.role[port]) << fld(FldRole
            )) | (32'(allowance) << fld(FldAllowance)));
endtask

// Rows that miss or lead to an avoided port point at local ports instead,
// except the rows of the global ports' own far groups
task automatic steer_rows(int avoid[$]);
  int local_ports[$];
  int global_ports[$];
  int next;
  int port;
  bit keep;
  logic [7:0] entry;
  ports_of(RoleLocal, local_ports);
  ports_of(RoleGlobal, global_ports);
  next = 0;
  for (int i = 0; i < GroupEntries; i++) begin
    entry = env.shadow.group_entry[i];
    port  = int'(entry[5:0]);
    keep  = entry[7] && port < P && env.role[port] != RoleUnused;
    foreach (avoid[k]) if (port == avoid[k]) keep = 1'b0;
    foreach (global_ports[k]) if (env.group_index(env.far_group[global_ports[k]]) == i) keep = 1'b1;
    if (keep) continue;
    table_write(0, i, entry_of(local_ports[next%local_ports.size()]));
    next++;
  end
  swap();
  env.build_dests();
endtask

task automatic wait_all_asleep(int ports[$], int limit);
  int waited;
  int awake;
  waited = 0;
  forever begin
    awake = -1;
    foreach (ports[i]) if (!out_sleep_ack[ports[i]]) awake = ports[i];
    if (awake < 0) break;
    @(posedge clk);
    waited++;
    if (waited > limit) env.fail($sformatf("port %0d not asleep after %0d cycles", awake, limit));
  end
endtask

// Ordered one-flit packets keep a port busy, so it stays awake
int trickle_src = -1;
int trickle_dst = -1;

always @(posedge clk) begin
  if (env != null && trickle_dst >= 0 && ($time / ClkPeriod) % longint'(TrickleGap) == 0)
    void'(fixed_packet(trickle_src, trickle_dst, 1, 1));
end

// Unordered level-0 packet for a remote group, random class
function automatic elh_tb_packet adapt_probe(int src, int group, int len);
  int tclass;
  tclass = int'($urandom % 2);
  return env.make_packet(
      src, tclass * NumLevels, flow_header(group_dest(group), tclass, 1'b0), len
  );
endfunction

task automatic wait_probe(elh_tb_packet pkt, int limit);
  int waited;
  waited = 0;
  while (!pkt.delivered_head && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

function automatic string probe_text(elh_tb_packet pkt, string expected);
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  return $sformatf(
      "seed %0d, packet %0d from port %0d vc %0d, head in at cycle %0d: expected %s, seen %s",
      seed,
      pkt.id,
      pkt.src,
      pkt.in_vc,
      pkt.t_in / ClkPeriod,
      expected,
      pkt.delivered_head ? $sformatf(
          "port %0d at cycle %0d", pkt.out_port, pkt.t_out / ClkPeriod
      ) : "no head out yet"
  );
endfunction

function automatic void pick_ports(ref int sources[$], ref int candidates[$], input int keep[$]);
  bit skip;
  sources.delete();
  candidates.delete();
  for (int p = 0; p < P; p++) begin
    if (env.role[p] == RoleEndpoint) sources.push_back(p);
    if (env.role[p] != RoleLocal && env.role[p] != RoleGlobal) continue;
    skip = 1'b0;
    foreach (keep[k]) if (p == keep[k]) skip = 1'b1;
    if (!skip) candidates.push_back(p);
  end
endfunction

// Fresh router for a cost case: reset ADAPT values, short cables, every
// neighbour hint at 0 and every group row valid
task automatic cost_boot();
  boot(-1, GroupEntries);
  adapt_program();
  set_cables(ShortCable);
  foreach (hint_force[p]) hint_force[p] = 0;
endtask

task automatic cost_cleanup();
  trickle_dst = -1;
  for (int p = 0; p < P; p++) begin
    env.drain_num[p] = 1;
    env.drain_den[p] = 1;
  end
  wait_quiet(20000);
  foreach (hint_force[p]) hint_force[p] = -1;
endtask

// ----------------------------------------------------------------------------
// Cost case (a): a saturated minimal port diverts onto a sleeping candidate
// ----------------------------------------------------------------------------
// The minimal port stops draining with its far buffer full beyond an
// allowance of 0. Every other local and global port sleeps with hint 0, except
// one global port kept awake with hint 2, which is offered as candidate 2 on
// every probe.
task automatic test_cost_saturated();
  int global_ports[$];
  int sources[$];
  int fill_sources[$];
  int candidates[$];
  int keep[$];
  int minimal;
  int awake_port;
  int used;
  int m;
  int c_asleep;
  int c_awake;
  int on_asleep;
  int on_awake;
  int woken;
  int worst;
  bit asleep_at[P];
  elh_tb_packet filler[$];
  elh_tb_packet pkt;
  cost_boot();
  ports_of(RoleGlobal, global_ports);
  minimal    = global_ports[$urandom%global_ports.size()];
  awake_port = minimal;
  while (awake_port == minimal) awake_port = global_ports[$urandom%global_ports.size()];
  keep = '{minimal, awake_port};
  steer_rows(keep);
  pick_ports(sources, candidates, keep);
  for (int p = 0; p < P; p++)
    if (env.role[p] == RoleEndpoint || env.role[p] == RoleLocal) fill_sources.push_back(p);
  hint_force[awake_port] = 2;

  // Far buffer of the minimal port full
  env.drain_num[minimal] = 0;
  set_allowance(minimal, 0);
  fill_vc(minimal, 0, 1'b1, fill_sources, filler);
  wait_all(filler, 20000, "filler");
  used     = FarDepth - NumVcs + 1;

  // Costs by the rule: the far-buffer fill alone, less two flits the link
  // model may drain on saved tokens, against the two kinds of candidate
  m        = model_minimal_cost(model_queue(model_backlog(used - 2, 0, 0), 0), 1'b0);
  c_asleep = model_candidate_cost(model_queue(0, 0), 1'b1);
  c_awake  = model_candidate_cost(model_queue(0, 2), 1'b0);
  $display(
      "cost_saturated: minimal port %0d cost at least %0d, sleeping candidates %0d, port %0d awake at %0d",
      minimal, m, c_asleep, awake_port, c_awake);
  if (!model_diverts(m, c_awake, 1'b0, m, 1'b0) || c_asleep >= c_awake)
    env.fail("setup does not give a diversion onto the sleeping candidate");

  trickle_src = minimal;
  trickle_dst = awake_port;
  set_idle(CostIdle);
  on_asleep = 0;
  on_awake  = 0;
  for (int k = 0; k < CostProbes; k++) begin
    wait_all_asleep(candidates, AsleepLimit);
    foreach (asleep_at[p]) asleep_at[p] = out_sleep_ack[p];
    pkt =
        adapt_probe(sources[$urandom%sources.size()], env.far_group[minimal], env.rand_range(1, 4));
    wait_probe(pkt, ProbeLimit);
    if (!pkt.delivered_head || pkt.out_port == minimal)
      env.fail(probe_text(pkt, $sformatf("a diversion away from port %0d", minimal)));
    if (pkt.out_port == awake_port) on_awake++;
    else if (asleep_at[pkt.out_port]) on_asleep++;
    else env.fail(probe_text(pkt, "a sleeping candidate or the awake one"));
    run_cycles(4 * MaxPacketFlits);
  end
  $display("MEASURE cost_saturated probes %0d diverted onto sleeping ports %0d onto port %0d %0d",
           CostProbes, on_asleep, awake_port, on_awake);

  // A row with no sleeping candidate is drawn with odds of 2 in 512
  if (on_asleep < CostProbes - 2)
    env.fail($sformatf(
             "only %0d of %0d probes diverted onto a sleeping candidate", on_asleep, CostProbes));
  cost_cleanup();
  check_wake_waits(on_asleep, woken, worst);
endtask

// ----------------------------------------------------------------------------
// Cost case (b): an idle minimal port never diverts onto a sleeping candidate
// ----------------------------------------------------------------------------
// Every other port sleeps. A long idle time then keeps the minimal port awake
// once a packet has woken it. Its cost is 0, and then 1 with a far-buffer
// fill of 40 flits beyond a raised allowance.
task automatic test_cost_idle();
  localparam int Allowance = 60;
  localparam int Fill = 100;
  int global_ports[$];
  int sources[$];
  int fill_sources[$];
  int candidates[$];
  int keep[$];
  int minimal;
  int trickle;
  int used;
  int m;
  int c;
  int flits;
  int len;
  elh_tb_packet filler[$];
  elh_tb_packet pkt;
  cost_boot();
  ports_of(RoleGlobal, global_ports);
  minimal = global_ports[$urandom%global_ports.size()];
  trickle = minimal;
  while (trickle == minimal) trickle = global_ports[$urandom%global_ports.size()];
  keep = '{minimal};
  pick_ports(sources, candidates, keep);
  for (int p = 0; p < P; p++)
    if (env.role[p] == RoleEndpoint || env.role[p] == RoleLocal) fill_sources.push_back(p);

  // Everything asleep, then the minimal port woken and held awake
  set_idle(CostIdle);
  candidates.push_back(minimal);
  wait_all_asleep(candidates, AsleepLimit);
  void'(candidates.pop_back());
  set_idle(65535);
  pkt = fixed_packet(trickle, minimal, 1, 1);
  wait_probe(pkt, ProbeLimit);
  if (!pkt.delivered_head) env.fail(probe_text(pkt, $sformatf("port %0d", minimal)));
  run_cycles(HintSettle);

  for (int phase = 0; phase < 2; phase++) begin
    if (phase == 1) begin
      env.drain_num[minimal] = 0;
      set_allowance(minimal, Allowance);
      flits = Fill;
      while (flits > 0) begin
        len = flits < MaxPacketFlits ? flits : MaxPacketFlits;
        filler.push_back(fixed_packet(fill_sources[$urandom%fill_sources.size()], minimal, 0, len));
        flits -= len;
      end
      wait_all(filler, 5000, "filler");
      run_cycles(HintSettle);
    end

    // One-flit probes add at most CostProbes flits to the fill
    used = phase == 0 ? 0 : Fill + CostProbes;
    m = model_minimal_cost(model_queue(model_backlog(used, env.allowance[minimal], 8), 0), 1'b0);
    c = model_candidate_cost(model_queue(0, 0), 1'b1);
    $display("cost_idle: phase %0d, minimal port %0d cost %0d, sleeping candidates %0d", phase,
             minimal, m, c);
    if (m != phase || model_diverts(m, 0, 1'b1, m, 1'b0))
      env.fail("setup does not give the idle case");
    for (int k = 0; k < CostProbes; k++) begin
      pkt = adapt_probe(sources[$urandom%sources.size()], env.far_group[minimal], 1);
      wait_probe(pkt, ProbeLimit);
      if (!pkt.delivered_head || pkt.out_port != minimal)
        env.fail(probe_text(pkt, $sformatf("minimal port %0d at cost %0d", minimal, phase)));
      foreach (candidates[i]) begin
        if (!out_sleep_ack[candidates[i]])
          env.fail(probe_text(pkt, $sformatf("port %0d left asleep", candidates[i])));
      end
      run_cycles(4 * MaxPacketFlits);
    end
    $display("MEASURE cost_idle phase %0d cost %0d probes %0d minimal %0d", phase, m, CostProbes,
             CostProbes);
  end
  set_idle(PwrIdleReset);
  cost_cleanup();
endtask

// ----------------------------------------------------------------------------
// Cost case (c): a sleeping minimal port against candidates dearer than the wake
// ----------------------------------------------------------------------------
// Every hint is 2 except the minimal port's. One global port is kept awake,
// costing 8 as a candidate, and every other candidate sleeps at 14. The
// sleeping minimal port costs 6 and takes every probe. With its own hint at 2
// it costs 10 and every probe goes to the awake port.
task automatic test_cost_wake();
  int global_ports[$];
  int sources[$];
  int candidates[$];
  int keep[$];
  int minimal;
  int awake_port;
  int m;
  int c;
  int expected;
  int woken;
  int worst;
  elh_tb_packet pkt;
  cost_boot();
  ports_of(RoleGlobal, global_ports);
  minimal    = global_ports[$urandom%global_ports.size()];
  awake_port = minimal;
  while (awake_port == minimal) awake_port = global_ports[$urandom%global_ports.size()];
  keep = '{minimal, awake_port};
  pick_ports(sources, candidates, keep);
  foreach (hint_force[p]) hint_force[p] = 2;
  hint_force[minimal] = 0;
  trickle_src = minimal;
  trickle_dst = awake_port;
  set_idle(CostIdle);

  for (int phase = 0; phase < 2; phase++) begin
    hint_force[minimal] = 2 * phase;
    run_cycles(HintSettle);
    m = model_minimal_cost(model_queue(0, hint_force[minimal]), 1'b1);
    c = model_candidate_cost(model_queue(0, 2), 1'b0);
    if (model_candidate_cost(model_queue(0, 2), 1'b1) < c || c <= AdaptWake)
      env.fail("setup does not price every candidate above the wake");
    expected = model_diverts(m, c, 1'b1, hint_force[minimal] * AdaptWeight, 1'b1) ? awake_port :
        minimal;
    $display(
        "cost_wake: phase %0d, sleeping minimal port %0d cost %0d, candidates %0d or more, expected port %0d",
        phase, minimal, m, c, expected);
    if (expected != (phase == 0 ? minimal : awake_port))
      env.fail("setup does not give the sleeping-minimal case");
    for (int k = 0; k < CostProbes; k++) begin
      candidates.push_back(minimal);
      wait_all_asleep(candidates, AsleepLimit);
      void'(candidates.pop_back());
      pkt = adapt_probe(sources[$urandom%sources.size()], env.far_group[minimal],
                        env.rand_range(1, 4));
      wait_probe(pkt, ProbeLimit);
      if (!pkt.delivered_head || pkt.out_port != expected)
        env.fail(probe_text(
                 pkt, $sformatf("port %0d (minimal cost %0d, candidate cost %0d)", expected, m, c)
                 ));
      run_cycles(4 * MaxPacketFlits);
    end
    $display(
        "MEASURE cost_wake phase %0d minimal cost %0d candidate cost %0d probes %0d on port %0d",
        phase, m, c, CostProbes, expected);
  end
  cost_cleanup();
  check_wake_waits(CostProbes, woken, worst);
endtask

// ----------------------------------------------------------------------------
// Cost case (d): a congested minimal port restores a shed class on demand
// ----------------------------------------------------------------------------
int     restore_class = -1;
int     restore_port_watch = -1;
int     restore_dest = -1;
longint restore_cycle;
longint restore_awake_cycle;
bit     offer_ready             [longint];

// Cycle by cycle: the restore, the restored port's wake, and whether that
// port would pass as candidate 2 for the probes' destination
always @(posedge clk) begin
  longint now;
  int inter;
  if (env != null && restore_class >= 0) begin
    now = $time / ClkPeriod;
    if (restore_cycle < 0 && class_up(restore_class)) restore_cycle = now;
    if (restore_cycle >= 0 && restore_awake_cycle < 0 && !out_sleep_req[restore_port_watch] &&
        !out_sleep_ack[restore_port_watch])
      restore_awake_cycle = now;
    inter = env.far_group[restore_port_watch];
    offer_ready[now] = lane_awake(restore_port_watch) && !port_shed(restore_port_watch) &&
        class_up(onward_class(inter, restore_dest));
  end
end

function automatic bit offer_stable(longint first, longint last);
  for (longint t = first; t <= last; t++)
  if (!offer_ready.exists(t) || !offer_ready[t]) return 1'b0;
  return 1'b1;
endfunction

// Consolidation sheds classes at 10 % load. The load stops, and an unshed
// global port's neighbour reports hint 7, so eligible packets for its far
// group cost 14 on it and find no candidate.
task automatic test_restore_on_demand();
  int global_ports[$];
  int sources[$];
  int minimal;
  int restored;
  int first_class;
  int shed_count;
  int waited;
  int m;
  int diverted;
  int offered;
  int first_minimal;
  longint first_in;
  longint bound;
  bit awake_after[GlobalSlots];
  elh_tb_packet probes[$];
  elh_tb_packet pkt;
  power_boot(PwrIdleReset);
  adapt_program();
  foreach (hint_force[p]) hint_force[p] = 0;
  ports_of(RoleGlobal, global_ports);
  for (int p = 0; p < P; p++) begin
    if (env.role[p] == RoleEndpoint || env.role[p] == RoleLocal) sources.push_back(p);
  end

  // Shed at low load
  set_load(LowLoadNum, LowLoadDen);
  power_gen_on = 1'b1;
  waited = 0;
  while (classes_shed() < expected_shed(
      awake_limit()
  ) && waited < 40000) begin
    run_cycles(100);
    waited += 100;
  end
  power_gen_on = 1'b0;
  shed_count   = classes_shed();
  $display("MEASURE restore_shed_classes %0d after %0d cycles", shed_count, waited);
  if (shed_count == 0 || shed_count != expected_shed(awake_limit()))
    env.fail(
        $sformatf(
        "%0d classes shed at 10 %% load, expected %0d", shed_count, expected_shed(awake_limit())));
  wait_quiet(20000);
  set_load(ReadyNum, ReadyDen);
  set_idle(CostIdle);
  wait_all_asleep(global_ports, AsleepLimit);

  // The class restored first is the last one shed, the lowest shed class
  first_class = -1;
  for (int k = GlobalSlots - 1; k >= 0; k--) if (!class_up(k)) first_class = k;
  foreach (awake_after[k]) awake_after[k] = class_up(k) || k == first_class;
  restored = -1;
  minimal  = -1;
  foreach (global_ports[i]) begin
    if (port_shed(global_ports[i])) continue;
    foreach (global_ports[j]) begin
      if (port_class(global_ports[j]) != first_class) continue;
      if (env.far_group[global_ports[j]] == env.far_group[global_ports[i]]) continue;
      if (!awake_after[onward_class(
              env.far_group[global_ports[j]], env.far_group[global_ports[i]]
          )])
        continue;
      minimal  = global_ports[i];
      restored = global_ports[j];
    end
  end
  if (minimal < 0) env.fail("no unshed global port that the restored class can relieve");
  m = model_minimal_cost(model_queue(0, 7), 1'b0);
  $display("restore: minimal port %0d (class %0d) cost %0d, class %0d restores port %0d", minimal,
           port_class(minimal), m, first_class, restored);
  if (!model_restore_request(m) || !model_diverts(m, model_candidate_cost(0, 1'b0), 1'b0, m, 1'b0))
    env.fail("setup does not give a restore request");

  // Probes for the congested port's group
  restore_port_watch  = restored;
  restore_dest        = env.far_group[minimal];
  restore_cycle       = -1;
  restore_awake_cycle = -1;
  offer_ready.delete();
  restore_class       = first_class;
  hint_force[minimal] = 7;
  run_cycles(HintSettle);
  if (restore_cycle >= 0) env.fail("class restored before any probe");
  for (int k = 0; k < RestoreProbes; k++) begin
    probes.push_back(adapt_probe(sources[k%sources.size()], restore_dest, env.rand_range(1, 4)));
    run_cycles(RestoreGap);
  end
  wait_all(probes, 10000, "probe");
  run_cycles(StatusMargin);

  // Restore within the bound of the first request
  first_minimal = -1;
  foreach (probes[i]) begin
    if (probes[i].out_port == minimal && (first_minimal < 0 ||
        probes[i].t_in < probes[first_minimal].t_in))
      first_minimal = i;
  end
  if (first_minimal < 0) env.fail("no probe took the congested minimal port");
  // The request reaches the controller a cycle after the choice, and the
  // class is awake three cycles later. One cycle either side allows for the
  // sampling edge.
  first_in = probes[first_minimal].t_in / ClkPeriod;
  bound = first_in + longint'(ChoiceStage) + longint'(RestoreDelay);
  $display(
      "MEASURE restore_on_demand first request head in at cycle %0d, class %0d awake at cycle %0d, expected %0d",
      first_in, restore_class, restore_cycle, bound);
  if (restore_cycle < bound - 1 || restore_cycle > bound + 1)
    env.fail(probe_text(
             probes[first_minimal],
             $sformatf(
                 "class %0d awake from cycle %0d, seen %s",
                 restore_class,
                 bound,
                 restore_cycle < 0 ? "never" : $sformatf(
                     "cycle %0d", restore_cycle
                 ))
             ));
  if (restore_awake_cycle < 0 ||
      restore_awake_cycle > restore_cycle + longint'(elh_tb_sleep_pkg::wake_time[restored]) +
      longint'(WakeSlack))
    env.fail($sformatf(
             "restored port %0d not awake within W %0d + %0d of cycle %0d",
             restored,
             elh_tb_sleep_pkg::wake_time[restored],
             WakeSlack,
             restore_cycle
             ));

  // Every probe that saw the restored port offered over its whole choice diverts
  diverted = 0;
  offered  = 0;
  foreach (probes[i]) begin
    pkt = probes[i];
    if (pkt.diverted) diverted++;
    if (!offer_stable(
            pkt.t_in / ClkPeriod - longint'(StatusMargin),
            pkt.t_in / ClkPeriod + longint'(StatusMargin)
        ))
      continue;
    offered++;
    if (!pkt.diverted)
      env.fail(probe_text(pkt, $sformatf("a diversion with port %0d offered at cost 0", restored)));
  end
  $display("MEASURE restore_on_demand probes %0d diverted %0d with port %0d offered %0d",
           probes.size(), diverted, restored, offered);
  if (offered < RestoreProbes / 4)
    env.fail($sformatf(
             "port %0d was offered to only %0d probes after the restore", restored, offered));
  restore_class = -1;
  foreach (hint_force[p]) hint_force[p] = -1;
  wait_quiet(20000);
endtask

// ----------------------------------------------------------------------------
// Use case 2
// ----------------------------------------------------------------------------
longint window_in [P];
longint window_out[P];

always @(posedge clk) begin
  if (env != null && env.window_on) begin
    for (int p = 0; p < P; p++) begin
      if (in_valid[p] && in_ready[p]) window_in[p]++;
      if (out_valid[p] && out_ready[p]) window_out[p]++;
    end
  end
end

// Flits taken and sent per port in the window, in percent of line rate, and
// the routes of the delivered hot packets
function automatic void print_congestion_ports(string name);
  string kind;
  real line;
  int minimal;
  int diverted;
  line = real'(CongestionWindow) * real'(ReadyNum) / real'(ReadyDen) / 100.0;
  for (int p = 0; p < P; p++) begin
    if (env.role[p] == RoleUnused) continue;
    kind = role_name(env.role[p]);
    if (p == env.hot_port) kind = {kind, " slow"};
    $display("MEASURE %s_port %0d %s in %0.1f out %0.1f", name, p, kind,
             real'(window_in[p]) / line, real'(window_out[p]) / line);
  end
  minimal  = 0;
  diverted = 0;
  foreach (env.pkts[id]) begin
    if (!env.pkts[id].delivered_head ||
        int'(env.pkts[id].taken[0].data[HdrGroupLsb+:GroupWidth]) != env.hot_group)
      continue;
    if (env.pkts[id].diverted) diverted++;
    else minimal++;
  end
  $display("MEASURE %s_hot_routes minimal %0d diverted %0d", name, minimal, diverted);
endfunction

// Upper bound on accepted throughput, in percent of offered, from the port
// roles. Endpoint outputs carry only the uniform traffic meant for them. Local
// and other global outputs fill up to line rate with diverted hot traffic, and
// the slow port carries a quarter of line rate.
function automatic real congestion_bound();
  int  endpoints;
  int  sources;
  int  diverting;
  real hot;
  real uniform;
  real share;
  real carried;
  endpoints = 0;
  diverting = 0;
  sources   = env.active_count();
  for (int p = 0; p < P; p++) begin
    if (env.role[p] == RoleEndpoint) endpoints++;
    if ((env.role[p] == RoleLocal || env.role[p] == RoleGlobal) && p != env.hot_port) diverting++;
  end
  hot     = real'(sources - global_count()) * real'(env.hot_pct) / 100.0;
  uniform = real'(sources) - hot;
  share   = uniform / real'(sources - 1);
  carried = 0.25 + real'(diverting) * (1.0 - share);
  if (carried > hot) carried = hot;
  return 100.0 * (uniform + carried) / real'(sources);
endfunction

// Half of the traffic to one remote group, whose global port drains at a
// quarter of line rate. With +cold=1 every port starts asleep and the window
// opens with the traffic.
task automatic test_congestion(int target_permille);
  int global_ports[$];
  int used_ports[$];
  int fill;
  int hot;
  int cold;
  int warmup;
  int ordered_hot;
  real offered;
  real accepted;
  real bound;
  real hot_share;
  real hot_all;
  string name;
  if (!$value$plusargs("fill=%d", fill)) fill = GroupEntries;
  if (!$value$plusargs("cold=%d", cold)) cold = 0;
  boot(-1, fill, RoleGlobal);
  ports_of(RoleGlobal, global_ports);
  if (global_ports.size() * 4 != env.active_count())
    env.fail($sformatf(
             "%0d global ports among %0d, not one in four", global_ports.size(), env.active_count()
             ));
  hot = global_ports[$urandom%global_ports.size()];
  env.set_hot(env.far_group[hot], hot);
  env.interleave      = 1'b1;
  env.gen_len_min     = 4;
  env.gen_len_max     = 4;
  env.gen_ordered_pct = HotOrderedPct;
  env.far_hint        = 1'b1;
  set_line_rate();
  set_cables(170);
  env.drain_num[hot] = ReadyNum;
  env.drain_den[hot] = 4 * ReadyDen;
  bound = congestion_bound();
  $display("congestion: hot group %0d through port %0d, own group %0d, %0d group entries%s",
           env.hot_group, hot, env.own_group, fill, cold != 0 ? ", cold start" : "");

  // Cold start: every used port asleep before the traffic starts
  warmup = CongestionWarmup;
  name   = "congestion";
  if (cold != 0) begin
    for (int p = 0; p < P; p++) if (env.role[p] != RoleUnused) used_ports.push_back(p);
    set_idle(64);
    wait_all_asleep(used_ports, AsleepLimit);
    set_idle(PwrIdleReset);
    warmup = 0;
    name   = "congestion_cold";
  end

  foreach (window_in[p]) begin
    window_in[p]  = 0;
    window_out[p] = 0;
  end
  generate_all(1'b1);
  run_cycles(warmup);
  env.window_on = 1'b1;
  run_cycles(CongestionWindow);
  env.window_on = 1'b0;
  generate_all(1'b0);
  env.drain_num[hot] = 1;
  env.drain_den[hot] = 1;
  offered = real'(env.active_count()) * real'(CongestionWindow) * real'(ReadyNum) / real'(ReadyDen);
  accepted = 100.0 * real'(env.flits_out_window) / offered;
  hot_share = 100.0 * real'(env.hot_sent) / real'(env.source_sent);
  hot_all = 100.0 * real'(env.hot_sent) / real'(env.all_sent);
  $display("MEASURE %s_percent %0.2f bound %0.2f", name, accepted, bound);
  $display("MEASURE %s_hot_share %0.1f of packets sent, %0.1f of endpoint and local packets", name,
           hot_all, hot_share);
  wait_quiet(60000);
  print_congestion_ports(name);

  ordered_hot = 0;
  foreach (env.pkts[id]) begin
    if (env.pkts[id].done && env.pkts[id].taken[0].data[HdrOrderedBit] &&
        int'(env.pkts[id].taken[0].data[HdrGroupLsb+:GroupWidth]) == env.hot_group)
      ordered_hot++;
  end
  $display("MEASURE %s_ordered_hot_packets %0d", name, ordered_hot);
  if (hot_share < 62.0 || hot_share > 72.0)
    env.fail($sformatf("hot share of the endpoint and local packets is %0.1f%%", hot_share));
  if (ordered_hot == 0) env.fail("no ordered packet to the hot group was delivered");
  if (accepted * 10.0 < real'(target_permille)) begin
    env.fail($sformatf(
             "accepted throughput %0.2f%% under congestion, target %0.1f%% (bound %0.2f%%)",
             accepted,
             real'(target_permille) / 10.0,
             bound
             ));
  end
endtask

// ----------------------------------------------------------------------------
// Backlog hint at the input pins
// ----------------------------------------------------------------------------
// Hint that every in_hint must carry: the largest backlog of the global ports,
// halved, from far-buffer credits in use and the cable allowance
function automatic int expected_hint(int credits[P], int allowance[P], role_e roles[P]);
  int backlog;
  int largest;
  largest = 0;
  for (int p = 0; p < P; p++) begin
    if (roles[p] != RoleGlobal) continue;
    backlog = credits[p] > allowance[p] ? (credits[p] - allowance[p]) / 32 : 0;
    if (backlog > 15) backlog = 15;
    if (backlog > largest) largest = backlog;
  end
  return largest / 2;
endfunction

// Every case is run and each mismatch printed, and the test fails at its end
int    hint_mismatches;
string hint_first_mismatch;

task automatic expect_in_hint(int expected, string when);
  string text;
  bit    seen;
  run_cycles(8);
  seen = 1'b0;
  repeat (16) begin
    @(posedge clk);
    for (int p = 0; p < P && !seen; p++) begin
      if (in_hint[p] !== HintWidth'(expected)) begin
        text = $sformatf(
            "%s: in_hint of port %0d is %0d, expected %0d (cycle %0d)",
            when,
            p,
            in_hint[p],
            expected,
            $time / ClkPeriod
        );
        $display("MISMATCH %s", text);
        if (hint_mismatches == 0) hint_first_mismatch = text;
        hint_mismatches++;
        seen = 1'b1;
      end
    end
  end
endtask

task automatic write_port_cfg(int port, role_e role, int allowance);
  env.role[port] = role;
  env.allowance[port] = allowance;
  reg_write(reg_addr(RegPortCfg, port), (32'(role) << fld(FldRole)) | (32'(allowance) << fld(
            FldAllowance)));
endtask

// Far credits returned at the pins since the last core reset
longint far_credits_back[P];

always @(posedge clk) begin
  for (int p = 0; p < P; p++) begin
    if (!rst_n) far_credits_back[p] = 0;
    else if (out_crd_valid[p]) far_credits_back[p]++;
  end
end

// Far buffers that stop draining hold a known number of credits once every
// packet has left, so the backlog is (C - A) / 32 with no queue in the router.
// The allowance and the roles are then rewritten with the router idle.
task automatic test_backlog_hint();
  localparam int GlobalFlits = 216;
  localparam int EndpointFlits = 324;
  int allowances[$];
  int allowances_rel[$] = '{-192, -191, -128, -127, -64, -63, 0, 1, 90};
  int local_ports[$];
  int global_ports[$];
  int endpoint_ports[$];
  int credits[P];
  int src;
  int hot_global;
  int hot_endpoint;
  role_e roles[P];
  elh_tb_packet sent[$];

  boot_awake();
  hint_mismatches = 0;
  env.gen_ordered_pct = 100;
  ports_of(RoleLocal, local_ports);
  ports_of(RoleGlobal, global_ports);
  ports_of(RoleEndpoint, endpoint_ports);
  src          = local_ports[$urandom%local_ports.size()];
  hot_global   = global_ports[$urandom%global_ports.size()];
  hot_endpoint = endpoint_ports[$urandom%endpoint_ports.size()];
  foreach (credits[p]) credits[p] = 0;
  expect_in_hint(0, "idle");

  // Fill two far buffers that return no credit
  env.drain_num[hot_global]   = 0;
  env.drain_num[hot_endpoint] = 0;
  for (int i = 0; i < GlobalFlits / MaxPacketFlits; i++)
    sent.push_back(env.packet_to(src, hot_global, MaxPacketFlits, 1));
  for (int i = 0; i < EndpointFlits / MaxPacketFlits; i++)
    sent.push_back(env.packet_to(src, hot_endpoint, MaxPacketFlits));
  foreach (sent[i]) wait_done(sent[i], 20000);
  run_cycles(64);
  // A link model may drain a flit or two before its drain stops, so the
  // credits in use are taken from the pins
  credits[hot_global] = int'(mon_count[hot_global][CntFlitsOut] - far_credits_back[hot_global]);
  credits[hot_endpoint] =
      int'(mon_count[hot_endpoint][CntFlitsOut] - far_credits_back[hot_endpoint]);
  $display("far credits in use: %0d on port %0d, %0d on port %0d", credits[hot_global], hot_global,
           credits[hot_endpoint], hot_endpoint);
  if (credits[hot_global] < 192 || credits[hot_endpoint] < credits[hot_global] + 64)
    env.fail("far buffers hold too few flits for the cases");
  foreach (allowances_rel[i]) begin
    if (credits[hot_global] + allowances_rel[i] <= 511)
      allowances.push_back(credits[hot_global] + allowances_rel[i]);
  end
  allowances.push_back(0);
  allowances.push_back(511);

  // Allowance steps around the backlog boundaries, and beyond the credits in use
  write_port_cfg(hot_endpoint, RoleEndpoint, 0);
  foreach (allowances[i]) begin
    write_port_cfg(hot_global, RoleGlobal, allowances[i]);
    roles = env.role;
    expect_in_hint(expected_hint(credits, env.allowance, roles), $sformatf(
                   "allowance %0d with %0d credits in use", allowances[i], credits[hot_global]));
  end

  // Only global ports count
  write_port_cfg(hot_global, RoleGlobal, 0);
  roles = env.role;
  expect_in_hint(expected_hint(credits, env.allowance, roles), "endpoint port with a backlog");
  write_port_cfg(hot_endpoint, RoleGlobal, 0);
  roles = env.role;
  expect_in_hint(expected_hint(credits, env.allowance, roles), "two global ports with a backlog");
  write_port_cfg(hot_endpoint, RoleEndpoint, 0);
  foreach (global_ports[i])
    write_port_cfg(global_ports[i], RoleLocal, env.allowance[global_ports[i]]);
  roles = env.role;
  expect_in_hint(expected_hint(credits, env.allowance, roles), "no global port");
  foreach (global_ports[i])
    write_port_cfg(global_ports[i], RoleGlobal, env.allowance[global_ports[i]]);

  // Credits home
  env.drain_num[hot_global]   = 1;
  env.drain_num[hot_endpoint] = 1;
  wait_quiet(5000);
  foreach (credits[p]) credits[p] = 0;
  roles = env.role;
  expect_in_hint(expected_hint(credits, env.allowance, roles), "credits returned");
  if (hint_mismatches != 0)
    env.fail($sformatf(
             "%0d cases of in_hint differ, the first %s", hint_mismatches, hint_first_mismatch));
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_adaptive_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "congestion":        test_congestion(800);
    "cost_saturated":    test_cost_saturated();
    "cost_idle":         test_cost_idle();
    "cost_wake":         test_cost_wake();
    "restore_on_demand": test_restore_on_demand();
    "backlog_hint":      test_backlog_hint();
    default:             found = 1'b0;
  endcase
endtask
