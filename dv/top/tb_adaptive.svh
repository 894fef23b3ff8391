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
// Committed counts seen from the pins
// ----------------------------------------------------------------------------
localparam int CommitIngressToCount = 6;
localparam int CommitEgressSlack = 8;
localparam int CommitSettle = 300;
localparam int CommitSettleLimit = 20000;
localparam int NoDivert = 255;

bit                       commit_watch;
longint                   watch_start;
longint                   watch_end;
int                       watch_in_id    [$];
longint                   watch_in_cycle [$];
longint                   watch_out_cycle[P] [$];
logic   [          P-1:0] watch_awake    [$];
logic   [GlobalSlots-1:0] watch_classes  [$];

// Flits at the pins, and the ports awake and unshed and the classes awake in
// every cycle
always @(posedge clk) begin
  logic [P-1:0] awake;
  logic [GlobalSlots-1:0] classes;
  if (env != null && commit_watch) begin
    for (int p = 0; p < P; p++) awake[p] = lane_awake(p) && !port_shed(p);
    for (int k = 0; k < GlobalSlots; k++) classes[k] = class_up(k);
    watch_awake.push_back(awake);
    watch_classes.push_back(classes);
    for (int p = 0; p < P; p++) begin
      if (in_valid[p] && in_ready[p]) begin
        watch_in_id.push_back(int'(in_flit[p].data[IdLsb+:32]));
        watch_in_cycle.push_back($time / ClkPeriod);
      end
      if (out_valid[p] && out_ready[p]) watch_out_cycle[p].push_back($time / ClkPeriod);
    end
  end
end

task automatic watch_begin();
  watch_in_id.delete();
  watch_in_cycle.delete();
  watch_awake.delete();
  watch_classes.delete();
  foreach (watch_out_cycle[p]) watch_out_cycle[p].delete();
  watch_start  = $time / ClkPeriod;
  commit_watch = 1'b1;
endtask

task automatic watch_finish();
  commit_watch = 1'b0;
  watch_end    = $time / ClkPeriod;
endtask

function automatic int watch_in_upto(longint cycle);
  int count = 0;
  foreach (watch_in_cycle[i]) if (watch_in_cycle[i] <= cycle) count++;
  return count;
endfunction

// Running sums over the watched cycles for one port at a time: flits of the
// delivered packets that left on the port, by their ingress cycle, and flits
// that the port sent
int sum_taken[$];
int sum_sent [$];

function automatic void watch_sums(int port);
  int span;
  int index;
  int id;
  span = int'(watch_end - watch_start) + 1;
  sum_taken.delete();
  sum_sent.delete();
  for (int k = 0; k < span; k++) begin
    sum_taken.push_back(0);
    sum_sent.push_back(0);
  end
  foreach (watch_in_cycle[i]) begin
    id = watch_in_id[i];
    if (!env.pkts.exists(id) || !env.pkts[id].delivered_head || env.pkts[id].out_port != port)
      continue;
    index = int'(watch_in_cycle[i] - watch_start);
    if (index >= 0 && index < span) sum_taken[index]++;
  end
  foreach (watch_out_cycle[port][i]) begin
    index = int'(watch_out_cycle[port][i] - watch_start);
    if (index >= 0 && index < span) sum_sent[index]++;
  end
  for (int k = 1; k < span; k++) begin
    sum_taken[k] += sum_taken[k-1];
    sum_sent[k] += sum_sent[k-1];
  end
endfunction

function automatic int taken_upto(longint cycle);
  longint index;
  index = cycle - watch_start;
  if (index < 0) return 0;
  if (index >= longint'(sum_taken.size())) index = longint'(sum_taken.size()) - 1;
  return sum_taken[index];
endfunction

function automatic int sent_upto(longint cycle);
  longint index;
  index = cycle - watch_start;
  if (index < 0) return 0;
  if (index >= longint'(sum_sent.size())) index = longint'(sum_sent.size()) - 1;
  return sum_sent[index];
endfunction

// The count of cycle c holds the flits taken at ingress up to cycle c - 6,
// less those granted up to c - 1, and a flit sent in cycle e was granted
// before e. Both bounds allow one cycle either way for the alignment of the
// pins to the stages, and the lower one allows granted flits still in the
// egress FIFO.
function automatic int count_upper(longint cycle);
  return taken_upto(cycle - longint'(CommitIngressToCount) + 1) - sent_upto(cycle - 1);
endfunction

function automatic int count_lower(longint cycle);
  return taken_upto(cycle - longint'(CommitIngressToCount) - 1) - sent_upto(cycle + 1) -
      CommitEgressSlack;
endfunction

function automatic int seed_value();
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  return seed;
endfunction

function automatic void commit_mismatch(int port, string access, longint first, longint last,
                                        string expected, string seen);
  env.fail($sformatf(
           "seed %0d, %s of COMMIT[%0d] in cycles %0d to %0d: expected %s, seen %s",
           seed_value(),
           access,
           port,
           first,
           last,
           expected,
           seen
           ));
endfunction

// Count and peak of one read, each against a value or a range
task automatic commit_check(int port, string access, int count_low, int count_high, int peak_low,
                            int peak_high, output int count, output int peak);
  longint first;
  longint last;
  commit_read(port, count, peak, first, last);
  $display("%s: COMMIT[%0d] count %0d peak %0d in cycles %0d to %0d", access, port, count, peak,
           first, last);
  if (count < count_low || count > count_high || peak < peak_low || peak > peak_high)
    commit_mismatch(port, access, first, last, $sformatf(
                    "count %0d to %0d, peak %0d to %0d", count_low, count_high, peak_low, peak_high
                    ), $sformatf("count %0d, peak %0d", count, peak));
endtask

// No flit queued, taken at ingress or sent by port for CommitSettle cycles
task automatic commit_settle(int port);
  int quiet;
  int waited;
  int taken;
  int sent;
  quiet  = 0;
  waited = 0;
  taken  = watch_in_cycle.size();
  sent   = watch_out_cycle[port].size();
  while (quiet < CommitSettle) begin
    @(posedge clk);
    waited++;
    quiet++;
    for (int p = 0; p < P; p++) if (env.queued_flits(p) != 0) quiet = 0;
    if (watch_in_cycle.size() != taken || watch_out_cycle[port].size() != sent) quiet = 0;
    taken = watch_in_cycle.size();
    sent  = watch_out_cycle[port].size();
    if (waited > CommitSettleLimit)
      env.fail($sformatf("traffic toward port %0d never settled", port));
  end
endtask

// Ports stay awake and consolidation sheds nothing, so every global port and
// every offset class is there for the candidates
task automatic commit_boot(int fill);
  int waited;
  bit shed;
  reset_all();
  wait_core_ready();
  read_build();
  reg_write(reg_addr(RegPwrIdle), 32'hFFFF << fld(FldIdleTime));
  reg_write(reg_addr(RegPwrShed), 32'h0);
  program_router(-1, fill);
  waited = 0;
  do begin
    shed = 1'b0;
    for (int p = 0; p < P; p++) if (env.role[p] == RoleGlobal && port_shed(p)) shed = 1'b1;
    for (int k = 0; k < GlobalSlots; k++) if (!class_up(k)) shed = 1'b1;
    if (shed) run_cycles(16);
    waited += 16;
    if (waited > 5000) env.fail("a class or a global port is shed with shedding off");
  end while (shed);
endtask

// ----------------------------------------------------------------------------
// Count and peak against flits held at one port
// ----------------------------------------------------------------------------
// VC 0 of an endpoint port is filled in its far buffer, which stops draining,
// so every later flit on VC 0 is committed to the port and never granted. The
// count is then the flits taken less the flits sent, and the peak follows it
// exactly. Each round adds held flits, reads once while they arrive and once
// settled, lets a few leave, and reads twice more.
localparam int PeakRounds = 3;
localparam int PeakExtra = 8;

task automatic test_commit_peak();
  int endpoint_ports[$];
  int sources[$];
  int dst;
  int flits;
  int len;
  int count;
  int peak;
  int held;
  int settled;
  int released;
  int sent;
  int low;
  int high;
  longint first;
  longint last;
  boot_awake();
  ports_of(RoleEndpoint, endpoint_ports);
  dst = endpoint_ports[$urandom%endpoint_ports.size()];
  for (int p = 0; p < P; p++) begin
    if (p != dst && (env.role[p] == RoleEndpoint || env.role[p] == RoleLocal)) sources.push_back(p);
  end
  env.interleave = 1'b1;
  watch_begin();
  commit_check(dst, "read after reset", 0, 0, 0, 0, count, peak);

  // Far buffer share of VC 0 and a few flits more, two of which the stopped
  // link model may still drain on saved tokens
  env.drain_num[dst] = 0;
  flits = FarDepth - NumVcs + 1 + PeakExtra;
  while (flits > 0) begin
    len = flits < MaxPacketFlits ? flits : MaxPacketFlits;
    void'(fixed_packet(sources[$urandom%sources.size()], dst, 0, len));
    flits -= len;
  end
  commit_settle(dst);
  held = watch_in_cycle.size() - watch_out_cycle[dst].size();
  $display("commit_peak: port %0d holds %0d flits on VC 0", dst, held);
  if (held < 1) env.fail($sformatf("port %0d sent every flit with its far buffer stopped", dst));
  commit_check(dst, "read after the fill", held, held, held, FarDepth + PeakExtra, count, peak);

  for (int round = 0; round < PeakRounds; round++) begin
    flits = 0;
    for (int k = 0; k < 2 + round; k++) begin
      len = env.rand_range(1, MaxPacketFlits);
      void'(fixed_packet(sources[$urandom%sources.size()], dst, 0, len));
      flits += len;
    end

    // While the flits arrive: nothing is granted, so the count is the flits
    // taken by its sample cycle and the peak equals it
    run_cycles(env.rand_range(3, 12));
    sent = watch_out_cycle[dst].size();
    commit_read(dst, count, peak, first, last);
    low  = watch_in_upto(first - longint'(CommitIngressToCount) - 1) - sent;
    high = watch_in_upto(last - longint'(CommitIngressToCount) + 1) - sent;
    $display("round %0d: COMMIT[%0d] count %0d peak %0d in cycles %0d to %0d, range %0d to %0d",
             round, dst, count, peak, first, last, low, high);
    if (count < low || count > high || peak != count)
      commit_mismatch(dst, $sformatf("round %0d read during %0d arriving flits", round, flits),
                      first, last, $sformatf("count %0d to %0d and the peak equal to it", low, high
                      ), $sformatf("count %0d, peak %0d", count, peak));

    // Settled and held
    commit_settle(dst);
    if (watch_out_cycle[dst].size() != sent)
      env.fail($sformatf("port %0d sent a flit while VC 0 had no far credit", dst));
    settled = watch_in_cycle.size() - watch_out_cycle[dst].size();
    if (settled != held + flits)
      env.fail($sformatf(
               "%0d flits held after %0d more were sent, expected %0d", settled, flits, held + flits
               ));
    commit_check(dst, $sformatf("round %0d settled read", round), settled, settled, settled,
                 settled, count, peak);

    // A few flits leave; the peak is the count of the last read
    env.drain_num[dst] = 1;
    run_cycles(2 + round);
    env.drain_num[dst] = 0;
    commit_settle(dst);
    released = watch_in_cycle.size() - watch_out_cycle[dst].size();
    if (released >= settled || released < 1)
      env.fail($sformatf("release left %0d of %0d held flits", released, settled));
    commit_check(dst, $sformatf("round %0d read after a release", round), released, released,
                 settled, settled, count, peak);

    // The read restarted the peak from the count it returned
    commit_check(dst, $sformatf("round %0d read again", round), released, released, released,
                 released, count, peak);
    held = released;
  end

  env.drain_num[dst] = 1;
  wait_quiet(20000);
  watch_finish();
endtask

// ----------------------------------------------------------------------------
// Burst toward a held port under the commit limit
// ----------------------------------------------------------------------------
// Every endpoint and local port sends a burst of unordered level-0 packets to
// the far group of one global port, whose out_ready is held low. The links
// send each packet whole, so an input has at most n = 1 packet toward it open
// at a time. ADAPT has a divert threshold of 255, which turns off the cost
// and hold rules, so every diversion comes from the limit rule. Two inputs
// also send one ordered packet each, which the rule never holds back. The
// peak of the held port must stay within
//
//   L - 1 + P x (4 + 8 x n) + X
//
// with L the limit and X the flits of the ordered packets and of any packet
// diverted onto the held port. The bound of Section 8.9 of the specification
// needs every other port below its limit; the upper bounds of their counts
// from the pins must show it, or the case fails as unfit.
localparam int BurstPackets = 3;
localparam int BurstLenMin = 5;
localparam int BurstOpen = 1;
localparam int BurstOrdered = 2;
localparam int BurstSettle = 64;

task automatic test_commit_burst();
  int global_ports[$];
  int sources[$];
  int ordered_sources[$];
  int slow;
  int group;
  int limit;
  int bound;
  int unheld;
  int count;
  int peak;
  int peak_upper;
  int peak_lower;
  int other_upper;
  int other_port;
  int diverted;
  int minimal;
  longint choice;
  int upper;
  int lower;
  int tclass;
  int waited;
  longint first[2];
  longint last[2];
  logic [31:0] data;
  elh_tb_packet burst[$];
  elh_tb_packet pkt;

  commit_boot(GroupEntries);
  reg_write(reg_addr(RegAdapt), (32'(AdaptWeight) << fld(FldHintWeight)) | (32'(NoDivert) << fld(
            FldDivert)) | (32'(AdaptReturn) << fld(FldReturn)) | (32'(AdaptWake) << fld(FldWakeCost
            )));
  foreach (hint_force[p]) hint_force[p] = 0;
  reg_read(reg_addr(RegAdaptLimit), data);
  limit = int'((data & spec_mask(FldCommitLimit)) >> fld(FldCommitLimit));
  if (data !== spec_reset(RegAdaptLimit))
    env.fail($sformatf("ADAPT_LIMIT reads %08h, reset value %08h", data, spec_reset(RegAdaptLimit)
             ));
  bound = limit - 1 + P * (4 + (MaxPacketFlits - 1) * BurstOpen);

  ports_of(RoleGlobal, global_ports);
  slow  = global_ports[$urandom%global_ports.size()];
  group = env.far_group[slow];
  for (int p = 0; p < P; p++)
    if (env.role[p] == RoleEndpoint || env.role[p] == RoleLocal) sources.push_back(p);
  sources.shuffle();
  for (int i = 0; i < BurstOrdered; i++) ordered_sources.push_back(sources[i]);
  $display("commit_burst: port %0d to group %0d held, %0d sources, limit %0d, bound %0d", slow,
           group, sources.size(), limit, bound);

  env.interleave = 1'b0;
  for (int p = 0; p < P; p++) begin
    env.inject_num[p] = 1;
    env.inject_den[p] = 1;
  end
  env.ready_hold[slow] = 1'b1;
  run_cycles(16);
  commit_read(slow, count, peak, first[0], last[0]);
  if (count != 0)
    commit_mismatch(slow, "read before the burst", first[0], last[0], "count 0", $sformatf(
                    "count %0d", count));

  // The burst
  watch_begin();
  foreach (sources[i]) begin
    for (int k = 0; k < BurstPackets; k++) begin
      tclass = int'($urandom % 2);
      if (k == 1 && i < BurstOrdered) begin
        pkt = env.make_packet(
            sources[i],
            tclass * NumLevels,
            flow_header(
                group_dest(group), tclass, 1'b1
            ),
            env.rand_range(
                BurstLenMin, MaxPacketFlits)
        );
      end else begin
        pkt = env.make_packet(
            sources[i],
            tclass * NumLevels,
            flow_header(
                group_dest(group), tclass, 1'b0
            ),
            env.rand_range(
                BurstLenMin, MaxPacketFlits)
        );
      end
      burst.push_back(pkt);
    end
  end
  waited = 0;
  foreach (burst[i]) begin
    while (burst[i].taken.size() != burst[i].sent.size()) begin
      run_cycles(1);
      waited++;
      if (waited > 5000) env.fail($sformatf("burst packet %0d was not taken whole", burst[i].id));
    end
  end
  run_cycles(BurstSettle);
  commit_read(slow, count, peak, first[1], last[1]);
  $display("commit_burst: COMMIT[%0d] count %0d peak %0d in cycles %0d to %0d", slow, count, peak,
           first[1], last[1]);

  // Release and drain, then bound the counts from the pins
  env.ready_hold[slow] = 1'b0;
  wait_quiet(20000);
  watch_finish();

  unheld   = 0;
  diverted = 0;
  minimal  = 0;
  foreach (burst[i]) begin
    if (burst[i].out_port != slow) continue;
    if (burst[i].taken[0].data[HdrOrderedBit] || burst[i].diverted) unheld += burst[i].taken.size();
  end

  // Every other port below the limit throughout
  other_upper = -1;
  other_port  = -1;
  for (int p = 0; p < P; p++) begin
    if (p == slow || env.role[p] == RoleUnused) continue;
    watch_sums(p);
    for (longint t = watch_start; t <= last[1]; t++) begin
      if (count_upper(t) > other_upper) begin
        other_upper = count_upper(t);
        other_port  = p;
      end
    end
  end
  $display("MEASURE commit_burst largest count bound of another port %0d (port %0d), limit %0d",
           other_upper, other_port, limit);
  if (other_upper >= limit)
    env.fail($sformatf(
             "seed %0d: case unfit, port %0d may have reached %0d committed flits against a limit of %0d",
             seed_value(),
             other_port,
             other_upper,
             limit
             ));

  // The held port: peak against the pins and against the bound
  watch_sums(slow);
  peak_upper = 0;
  peak_lower = 0;
  for (longint t = first[0]; t <= last[1]; t++) begin
    if (count_upper(t) > peak_upper) peak_upper = count_upper(t);
    if (t >= last[0] && t <= first[1] && count_lower(t) > peak_lower) peak_lower = count_lower(t);
  end
  $display("MEASURE commit_burst peak %0d bound %0d (limit %0d, unheld flits %0d), pins %0d to %0d",
           peak, bound + unheld, limit, unheld, peak_lower, peak_upper);
  if (peak > bound + unheld)
    commit_mismatch(slow, "read after the burst", first[1], last[1], $sformatf(
                    "peak at most %0d", bound + unheld), $sformatf("peak %0d", peak));
  if (peak < peak_lower || peak > peak_upper)
    commit_mismatch(slow, "read after the burst", first[1], last[1], $sformatf(
                    "peak %0d to %0d from the flits at the pins", peak_lower, peak_upper),
                    $sformatf("peak %0d", peak));
  if (peak < limit)
    env.fail(
        $sformatf(
        "seed %0d: case unfit, the peak %0d never reached the limit %0d", seed_value(), peak, limit
        ));

  // Diversions only at the limit, and always once the limit is surely reached
  foreach (burst[i]) begin
    pkt = burst[i];
    if (pkt.taken[0].data[HdrOrderedBit]) continue;
    choice = pkt.t_in / ClkPeriod + longint'(ChoiceStage);
    if (pkt.diverted) begin
      diverted++;
      upper = count_upper(choice - 1);
      if (upper < limit)
        env.fail(probe_text(
                 pkt,
                 $sformatf(
                     "minimal port %0d, whose count was at most %0d in cycle %0d, below the limit %0d",
                     slow,
                     upper,
                     choice - 1,
                     limit)
                 ));
    end else begin
      minimal++;
      lower = count_lower(choice - 1);
      if (lower >= limit)
        env.fail(probe_text(
                 pkt,
                 $sformatf(
                     "a candidate below its limit, as port %0d held at least %0d flits in cycle %0d",
                     slow,
                     lower,
                     choice - 1)
                 ));
    end
  end
  $display("MEASURE commit_burst packets minimal %0d diverted %0d ordered %0d", minimal, diverted,
           BurstOrdered);
  if (diverted == 0) env.fail("no packet of the burst was diverted");
  foreach (hint_force[p]) hint_force[p] = -1;
endtask

// ----------------------------------------------------------------------------
// Committed count of the slow port under use case 2
// ----------------------------------------------------------------------------
// COMMIT of the slow port is read when the traffic starts, at 2,000 cycles, at
// the window's start and at its end. Between two reads a and b, with count
// c_a returned by a and peak p_b by b, the count stays within
//
//   max(c_a, H) + P x (4 + 8 x n) + X
//
// n is 2, as hot packets use the two level-0 VCs and the links interleave VCs.
// X is the flits committed between the reads of the packets that the limit
// rule does not hold back: ordered and other ineligible packets, such as
// those from global ports, packets diverted onto the slow port, and eligible
// packets that took it while its count was surely at the limit, which were
// offered no candidate below its own. H is L - 1, or more where the pins
// cannot tell whether an eligible packet that took the slow port saw the
// count below the limit: the largest count such a packet may have seen.
localparam int CommitEarly = 2000;
localparam int CongestionOpen = 2;

int     global_upper         [P] [$];
longint congestion_read_first[$];
longint congestion_read_last [$];
longint congestion_read_mark [$];
int     congestion_read_count[$];
int     congestion_read_peak [$];

task automatic run_until(longint cycle);
  while ($time / ClkPeriod < cycle) @(posedge clk);
endtask

task automatic congestion_read(int port, longint mark);
  int count;
  int peak;
  longint first;
  longint last;
  commit_read(port, count, peak, first, last);
  congestion_read_first.push_back(first);
  congestion_read_last.push_back(last);
  congestion_read_mark.push_back(mark);
  congestion_read_count.push_back(count);
  congestion_read_peak.push_back(peak);
endtask

// A global port is offered as candidate 2 only while it passes the tests of
// Section 8.3 of the specification, which read the state of a few cycles
// before the choice. When every such port passes over the whole span and
// each is below its limit, the packet was offered a candidate below its limit.
function automatic bit candidate_below_limit(elh_tb_packet pkt, int slow, int limit);
  longint ingress;
  longint index;
  int group;
  int passing;
  bit passes;
  ingress = pkt.t_in / ClkPeriod;
  group   = int'(pkt.taken[0].data[HdrGroupLsb+:GroupWidth]);
  passing = 0;
  for (int p = 0; p < P; p++) begin
    if (p == slow || env.role[p] != RoleGlobal || env.far_group[p] == group) continue;
    passes = 1'b1;
    for (longint t = ingress - 4; t <= ingress + 2; t++) begin
      index = t - watch_start;
      if (index < 0 || index >= longint'(watch_awake.size()) || !watch_awake[index][p] ||
          !watch_classes[index][onward_class(
              env.far_group[p], group
          )])
        passes = 1'b0;
    end
    if (!passes) continue;
    passing++;
    index = ingress + longint'(ChoiceStage) - 1 - watch_start;
    if (global_upper[p][index] >= limit) return 1'b0;
  end
  return passing > 0;
endfunction

task automatic congestion_commit_check(string name, int slow, int limit, int warmup);
  int held_top;
  int unheld[4];
  int bound;
  int upper;
  int lower;
  int kind;
  int window_peak;
  int window_bound;
  longint choice;
  longint first;
  longint last;
  elh_tb_packet pkt;
  int packet_kind[int];
  int at_limit;
  int below_limit;
  elh_tb_packet first_case;
  // Upper bounds on the counts of the other global ports, cycle by cycle
  for (int p = 0; p < P; p++) begin
    global_upper[p].delete();
    if (p == slow || env.role[p] != RoleGlobal) continue;
    watch_sums(p);
    for (longint t = watch_start; t <= watch_end; t++) global_upper[p].push_back(count_upper(t));
  end
  watch_sums(slow);

  // Kind of every packet that left on the slow port: -1 held, else its category
  at_limit    = 0;
  below_limit = 0;
  foreach (env.pkts[id]) begin
    pkt = env.pkts[id];
    if (!pkt.delivered_head || pkt.out_port != slow || pkt.t_in / ClkPeriod < watch_start) continue;
    choice = pkt.t_in / ClkPeriod + longint'(ChoiceStage);
    if (pkt.taken[0].data[HdrOrderedBit]) kind = 0;
    else if (env.role[pkt.src] == RoleGlobal) kind = 1;
    else if (pkt.diverted) kind = 2;
    else if (!env.eligible(pkt.src, pkt.in_vc, pkt.taken[0].data)) kind = 1;
    else if (count_lower(choice - 1) >= limit) kind = 3;
    else kind = -1;
    packet_kind[id] = kind;
    if (kind == 3) begin
      at_limit++;
      if (candidate_below_limit(pkt, slow, limit)) begin
        below_limit++;
        if (first_case == null) first_case = pkt;
      end
    end
  end

  window_peak  = 0;
  window_bound = 0;
  for (int r = 1; r < congestion_read_peak.size(); r++) begin
    first = congestion_read_first[r-1];
    last  = congestion_read_last[r];
    foreach (unheld[k]) unheld[k] = 0;
    foreach (watch_in_cycle[i]) begin
      if (!packet_kind.exists(watch_in_id[i]) || packet_kind[watch_in_id[i]] < 0) continue;
      if (watch_in_cycle[i] + longint'(CommitIngressToCount) + 1 < first ||
          watch_in_cycle[i] > last)
        continue;
      unheld[packet_kind[watch_in_id[i]]]++;
    end
    held_top = limit - 1;
    foreach (packet_kind[id]) begin
      if (packet_kind[id] >= 0) continue;
      choice = env.pkts[id].t_in / ClkPeriod + longint'(ChoiceStage);
      if (choice < first - 8 || choice > last) continue;
      if (count_upper(choice - 1) > held_top) held_top = count_upper(choice - 1);
    end
    bound = (congestion_read_count[r-1] > held_top ? congestion_read_count[r-1] : held_top) +
        P * (4 + (MaxPacketFlits - 1) * CongestionOpen) + unheld[0] + unheld[1] + unheld[2] +
        unheld[3];

    // The peak also lies between the counts that the pins allow
    upper = 0;
    lower = 0;
    for (longint t = first; t <= last; t++) begin
      if (count_upper(t) > upper) upper = count_upper(t);
      if (t >= congestion_read_last[r-1] && t <= congestion_read_first[r] && count_lower(t) > lower)
        lower = count_lower(t);
    end
    $display(
        "MEASURE %s_commit_peak cycles %0d to %0d peak %0d bound %0d (limit %0d, held top %0d, unheld flits: ordered %0d, ineligible %0d, diverted onto it %0d, minimal at the limit %0d), pins %0d to %0d",
        name, congestion_read_mark[r-1], congestion_read_mark[r], congestion_read_peak[r], bound,
        limit, held_top, unheld[0], unheld[1], unheld[2], unheld[3], lower, upper);
    if (congestion_read_mark[r-1] >= longint'(warmup)) begin
      if (congestion_read_peak[r] > window_peak) window_peak = congestion_read_peak[r];
      if (bound > window_bound) window_bound = bound;
    end
    if (congestion_read_peak[r] > bound)
      commit_mismatch(slow, $sformatf("read at cycle %0d of the traffic", congestion_read_mark[r]),
                      congestion_read_first[r], congestion_read_last[r], $sformatf(
                      "peak at most %0d", bound), $sformatf("peak %0d", congestion_read_peak[r]));
    if (congestion_read_peak[r] < lower || congestion_read_peak[r] > upper)
      commit_mismatch(slow, $sformatf("read at cycle %0d of the traffic", congestion_read_mark[r]),
                      congestion_read_first[r], congestion_read_last[r], $sformatf(
                      "peak %0d to %0d from the flits at the pins", lower, upper), $sformatf(
                      "peak %0d", congestion_read_peak[r]));
  end
  $display("MEASURE %s_commit_window_peak %0d bound %0d", name, window_peak, window_bound);
  $display("MEASURE %s_commit_minimal_at_limit packets %0d, with candidate 2 below its limit %0d",
           name, at_limit, below_limit);
  if (first_case != null)
    env.fail(probe_text(
             first_case,
             $sformatf(
                 "a diversion, port %0d being at its limit %0d and every candidate 2 below its own",
                 slow,
                 limit)
             ));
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

// Ordered packets always take the slow port, so the hot ones must stay well
// below its drain of a quarter of line rate, or its queue grows whatever the
// adaptive stage does. The share of all packets, in permille, puts them at a
// third of that drain.
function automatic int ordered_share();
  real hot;
  int  share;
  hot   = real'(env.active_count() - global_count()) * real'(env.hot_pct) / 100.0;
  share = int'(1000.0 * 0.25 / 3.0 / hot + 0.5);
  return share < 1 ? 1 : share;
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
  int limit;
  int count;
  int peak;
  longint first;
  longint last;
  longint start;
  logic [31:0] data;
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
  env.interleave           = 1'b1;
  env.gen_len_min          = 4;
  env.gen_len_max          = 4;
  env.gen_ordered_permille = ordered_share();
  env.far_hint             = 1'b1;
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
  loss_start();
  reg_read(reg_addr(RegAdaptLimit), data);
  limit = int'((data & spec_mask(FldCommitLimit)) >> fld(FldCommitLimit));
  if (data !== spec_reset(RegAdaptLimit))
    env.fail($sformatf("ADAPT_LIMIT reads %08h, reset value %08h", data, spec_reset(RegAdaptLimit)
             ));
  commit_read(hot, count, peak, first, last);
  if (count != 0)
    commit_mismatch(hot, "read before the traffic", first, last, "count 0", $sformatf(
                    "count %0d", count));

  // COMMIT of the slow port read at the start, at 2,000 cycles and at both
  // ends of the window
  congestion_read_first.delete();
  congestion_read_last.delete();
  congestion_read_mark.delete();
  congestion_read_count.delete();
  congestion_read_peak.delete();
  watch_begin();
  start = $time / ClkPeriod;
  generate_all(1'b1);
  if (warmup == 0) env.window_on = 1'b1;
  congestion_read(hot, 0);
  run_until(start + longint'(CommitEarly));
  congestion_read(hot, longint'(CommitEarly));
  if (warmup > 0) begin
    run_until(start + longint'(warmup));
    env.window_on = 1'b1;
    congestion_read(hot, longint'(warmup));
  end
  run_until(start + longint'(warmup) + longint'(CongestionWindow));
  env.window_on = 1'b0;
  generate_all(1'b0);
  congestion_read(hot, longint'(warmup) + longint'(CongestionWindow));
  env.drain_num[hot] = 1;
  env.drain_den[hot] = 1;
  offered = real'(env.active_count()) * real'(CongestionWindow) * real'(ReadyNum) / real'(ReadyDen);
  accepted = 100.0 * real'(env.flits_out_window) / offered;
  hot_share = 100.0 * real'(env.hot_sent) / real'(env.source_sent);
  hot_all = 100.0 * real'(env.hot_sent) / real'(env.all_sent);
  $display("MEASURE %s_percent %0.2f bound %0.2f", name, accepted, bound);
  $display("MEASURE %s_hot_share %0.1f of packets sent, %0.1f of endpoint and local packets", name,
           hot_all, hot_share);
  loss_report();
  wait_quiet(60000);
  watch_finish();
  print_congestion_ports(name);
  congestion_commit_check(name, hot, limit, warmup);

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
  env.gen_ordered_permille = 1000;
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
    "commit_peak":       test_commit_peak();
    "commit_burst":      test_commit_burst();
    default:             found = 1'b0;
  endcase
endtask
