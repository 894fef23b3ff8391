// ============================================================================
// tb_latency.svh : zero-load latency of diverted and paced packets
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int SteerWeight = 15;
localparam int SteerHint = 7;
localparam int TrainPackets = 8;
localparam int BankSettleLimit = 20000;
localparam int SampleSources = 6;
localparam int SampleRows = 32;
localparam int AttemptLimit = 400;

// Worst figures of the packets a test measures
int lat_min_worst;
int lat_nonmin_worst;
int lat_min_count;
int lat_nonmin_count;
int lat_min_src;
int lat_min_dst;
int lat_nonmin_src;
int lat_nonmin_dst;

function automatic void lat_clear();
  lat_min_worst    = 0;
  lat_nonmin_worst = 0;
  lat_min_count    = 0;
  lat_nonmin_count = 0;
  lat_min_src      = -1;
  lat_min_dst      = -1;
  lat_nonmin_src   = -1;
  lat_nonmin_dst   = -1;
endfunction

// ----------------------------------------------------------------------------
// Setup
// ----------------------------------------------------------------------------
// Ports stay awake and consolidation sheds nothing, because a lane that
// sleeps or a shed global port adds its wake to the figure. The bank margin
// keeps its reset value unless the plusarg bank_margin sets it, which is for
// diagnosis only.
int bank_margin = PwrMarginReset;

task automatic latency_boot(int fill);
  if (!$value$plusargs("bank_margin=%d", bank_margin)) bank_margin = PwrMarginReset;
  boot_awake(-1, fill);
  reg_write(reg_addr(RegPwrAwake), (32'(bank_margin) << fld(FldBankMargin)) | spec_mask(FldAwakeMin
            ));
  env.latency_check = 1'b0;
  lat_clear();
endtask

// Steering: with hint weight 15 and hint 7 everywhere but the target, an
// eligible packet costs its minimal port 105 against 0 for the target and 105
// for any other candidate. It leaves on the target whenever the target is
// offered and on its minimal port otherwise.
task automatic steer_setup();
  reg_write(reg_addr(RegAdapt), (32'(SteerWeight) << fld(FldHintWeight)) | (32'(0) << fld(FldDivert
            )) | (32'(1) << fld(FldReturn)) | (32'(24) << fld(FldWakeCost)));
endtask

task automatic steer_to(int target);
  foreach (hint_force[p]) hint_force[p] = target < 0 ? 0 : (p == target ? 0 : SteerHint);
  run_cycles(8);
endtask

function automatic int pick_other(ref int ports[$], input int skip);
  int port;
  do port = ports[$urandom%ports.size()]; while (port == skip);
  return port;
endfunction

// Unordered level-0 packet to the far group of global port minimal
function automatic elh_tb_packet eligible_packet(int src, int minimal, int len);
  int tclass;
  tclass = int'($urandom % 2);
  return env.make_packet(
      src, tclass * NumLevels, flow_header(group_dest(env.far_group[minimal]), tclass, 1'b0), len
  );
endfunction

`ifndef ELH_TB_NO_PEEK
function automatic int banks_awake(int port);
  return $countones(u_dut.bank_awake[port]);
endfunction
`else
function automatic int banks_awake(int port);
  return 1;
endfunction
`endif

// ----------------------------------------------------------------------------
// Figures
// ----------------------------------------------------------------------------
// The head of a measured packet left at zero load: it has not waited for a
// lane that was down, and a diverted one took a legal port and VC.
function automatic void lat_record(elh_tb_packet pkt);
  int latency;
  longint first;
  longint last;
  first = pkt.t_in / ClkPeriod;
  last  = pkt.t_out / ClkPeriod;
  if (!pkt.delivered_head) begin
    env.fail($sformatf("packet %0d from port %0d not delivered", pkt.id, pkt.src));
    return;
  end
  if (elh_tb_sleep_pkg::span_overlap(pkt.out_port, first, last) >= 0) begin
    env.fail($sformatf(
             "port %0d was not awake for packet %0d (%s)",
             pkt.out_port,
             pkt.id,
             elh_tb_sleep_pkg::span_text(
                 pkt.out_port, first, last
             )
             ));
    return;
  end
  if (pkt.diverted && pkt.out_vc != env.diverted_vc(pkt.src, pkt.in_vc, pkt.out_port)) begin
    env.fail($sformatf(
             "packet %0d diverted from port %0d onto port %0d vc %0d",
             pkt.id,
             pkt.src,
             pkt.out_port,
             pkt.out_vc
             ));
    return;
  end
  latency = int'(last - first);
  if (pkt.diverted) begin
    lat_nonmin_count++;
    if (latency > lat_nonmin_worst) begin
      lat_nonmin_worst = latency;
      lat_nonmin_src   = pkt.src;
      lat_nonmin_dst   = pkt.out_port;
    end
  end else begin
    lat_min_count++;
    if (latency > lat_min_worst) begin
      lat_min_worst = latency;
      lat_min_src   = pkt.src;
      lat_min_dst   = pkt.out_port;
    end
  end
endfunction

task automatic lat_report(string name);
  $display("MEASURE %s_minimal_max_cycles %0d (%0d packets, worst from port %0d to %0d)", name,
           lat_min_worst, lat_min_count, lat_min_src, lat_min_dst);
  $display("MEASURE %s_nonmin_max_cycles %0d (%0d packets, worst from port %0d to %0d)", name,
           lat_nonmin_worst, lat_nonmin_count, lat_nonmin_src, lat_nonmin_dst);
  if (lat_nonmin_count == 0) env.fail("no packet was diverted");
  if (lat_min_worst > LatencyLimit)
    env.fail($sformatf(
             "minimal latency %0d cycles from port %0d to %0d, limit %0d",
             lat_min_worst,
             lat_min_src,
             lat_min_dst,
             LatencyLimit
             ));
  if (lat_nonmin_worst > LatencyLimitNonmin)
    env.fail($sformatf(
             "non-minimal latency %0d cycles from port %0d to %0d, limit %0d",
             lat_nonmin_worst,
             lat_nonmin_src,
             lat_nonmin_dst,
             LatencyLimitNonmin
             ));
endtask

// ----------------------------------------------------------------------------
// Non-minimal zero-load latency
// ----------------------------------------------------------------------------
// Every pair of an eligible input (endpoint or local) and a port that can
// carry a diverted packet (local or global). Each packet goes alone, and the
// flow is repeated until one of its packets leaves on the target.
//
// With the plusarg pairs the test takes a sample instead: a few random
// targets with six random inputs each. The full preset cannot write the whole
// group table within the run time limit, so each sampled target gets its own
// block of group-table rows, which makes candidate 1 offer it often enough.
task automatic test_latency_nonmin();
  int sample;
  int sources[$];
  int targets[$];
  int global_ports[$];
  int pair_src[$];
  int pair_dst[$];
  int picked[$];
  int rows;
  int src;
  int target;
  int minimal;
  int attempts;
  int measured;
  bit reached;
  bit held[int];
  elh_tb_packet pkt;
  if (!$value$plusargs("pairs=%d", sample)) sample = 0;
  latency_boot(sample > 0 ? 0 : GroupEntries);
  steer_setup();
  foreach (env.role[p]) begin
    if (env.role[p] == RoleEndpoint || env.role[p] == RoleLocal) sources.push_back(p);
    if (env.role[p] == RoleLocal || env.role[p] == RoleGlobal) targets.push_back(p);
  end
  ports_of(RoleGlobal, global_ports);
  if (global_ports.size() < 2) env.fail("role plan has fewer than two global ports");

  // Pairs grouped by target
  if (sample > 0) begin
    targets.shuffle();
    while (targets.size() * SampleSources > sample + SampleSources - 1) void'(targets.pop_back());
    foreach (targets[t]) begin
      rows = 0;
      for (int i = 0; i < GroupEntries && rows < SampleRows; i++) begin
        if (env.shadow.group_entry[i][7] || i % 97 == 5 || i == 102) continue;
        table_write(0, i, entry_of(targets[t]));
        rows++;
      end
    end
    swap();
    env.build_dests();
  end
  foreach (targets[t]) begin
    picked = sources;
    if (sample > 0) begin
      picked.shuffle();
      while (picked.size() > SampleSources) void'(picked.pop_back());
    end
    foreach (picked[s]) begin
      pair_dst.push_back(targets[t]);
      pair_src.push_back(picked[s]);
    end
  end

  measured = 0;
  foreach (pair_src[i]) begin
    src    = pair_src[i];
    target = pair_dst[i];

    // A lane may have slept since the boot, so one ordered packet wakes it
    if (i == 0 || pair_dst[i-1] != target) begin
      steer_to(-1);
      pkt = fixed_packet(sources[0], target, 0, 1);
      wait_done(pkt, 2000);
      while (out_sleep_req[target] || out_sleep_ack[target]) run_cycles(1);
      run_cycles(16);
      steer_to(target);
    end

    minimal  = pick_other(global_ports, target);
    attempts = 0;
    reached  = 1'b0;
    while (!reached) begin
      pkt = eligible_packet(src, minimal, env.rand_range(1, MaxPacketFlits));
      wait_done(pkt, 500);
      lat_record(pkt);
      reached = pkt.diverted && pkt.out_port == target;
      // An equal-cost candidate is legal only while the hold bit of this
      // input and minimal port is set, which an earlier diversion sets
      if (pkt.diverted && pkt.out_port != target && !held.exists(src * 64 + minimal))
        env.fail($sformatf(
                 "packet %0d diverted onto port %0d, which cost as much as minimal port %0d",
                 pkt.id,
                 pkt.out_port,
                 minimal
                 ));
      if (pkt.diverted) held[src*64+minimal] = 1'b1;
      if (!pkt.diverted && pkt.out_port != minimal)
        env.fail($sformatf("packet %0d left on port %0d, minimal %0d", pkt.id, pkt.out_port, minimal
                 ));
      attempts++;
      if (attempts >= AttemptLimit && !reached)
        env.fail(
            $sformatf(
            "no packet from port %0d diverted onto port %0d in %0d tries", src, target, attempts));
      run_cycles(12);
    end
    measured++;
  end
  foreach (hint_force[p]) hint_force[p] = -1;
  wait_quiet(2000);
  $display("MEASURE latency_nonmin_pairs %0d", measured);
  if (measured == 0) env.fail("no pair was measured");
  lat_report("latency_nonmin");
endtask

// ----------------------------------------------------------------------------
// Paced 9-flit trains with one bank awake
// ----------------------------------------------------------------------------
// Each eligible input sends two trains of 9-flit packets at line rate while
// the rest of the router is idle: one on minimal routes with every hint at 0,
// one steered toward a global port. A train starts only when its input port
// has shut every bank but one.
task automatic test_latency_paced();
  int sources[$];
  int global_ports[$];
  int src;
  int dst;
  int minimal;
  int target;
  int waited;
  int awake;
  int one_bank_starts;
  longint train_worst;
  elh_tb_packet train[$];
  latency_boot(0);
  steer_setup();
  foreach (env.role[p]) begin
    if (env.role[p] == RoleEndpoint || env.role[p] == RoleLocal) sources.push_back(p);
  end
  ports_of(RoleGlobal, global_ports);
  if (global_ports.size() < 2) env.fail("role plan has fewer than two global ports");
  for (int p = 0; p < P; p++) begin
    env.inject_num[p] = ReadyNum;
    env.inject_den[p] = ReadyDen;
  end
  one_bank_starts = 0;
  foreach (sources[s]) begin
    src = sources[s];
    for (int kind = 0; kind < 2; kind++) begin
      waited = 0;
      awake  = banks_awake(src);
      while (awake != 1 && bank_margin == PwrMarginReset) begin
        run_cycles(16);
        waited += 16;
        awake = banks_awake(src);
        if (waited > BankSettleLimit)
          env.fail($sformatf(
                   "port %0d still has %0d banks awake %0d cycles after its last train",
                   src,
                   awake,
                   waited
                   ));
      end
      if (awake == 1) one_bank_starts++;
      train.delete();
      if (kind == 0) begin
        steer_to(-1);
        dst = env.pick_output();
        for (int k = 0; k < TrainPackets; k++) begin
          train.push_back(env.packet_to(src, dst, MaxPacketFlits, 0, 0));
        end
      end else begin
        target  = global_ports[s%global_ports.size()];
        minimal = pick_other(global_ports, target);
        steer_to(target);
        for (int k = 0; k < TrainPackets; k++) begin
          train.push_back(eligible_packet(src, minimal, MaxPacketFlits));
        end
      end
      wait_all(train, 4000, "train");
      train_worst = 0;
      foreach (train[k]) begin
        lat_record(train[k]);
        if (train[k].t_out - train[k].t_in > train_worst)
          train_worst = train[k].t_out - train[k].t_in;
      end
      $display(
          "MEASURE latency_paced_train port %0d %s, %0d banks awake at the start, first %0d cycles, worst %0d",
          src, kind == 0 ? "minimal" : "steered", awake,
          int'((train[0].t_out - train[0].t_in) / ClkPeriod), int'(train_worst / ClkPeriod));
      wait_quiet(2000);
    end
  end
  steer_to(-1);
  foreach (hint_force[p]) hint_force[p] = -1;
  $display("MEASURE latency_paced_trains %0d, %0d from one awake bank, bank margin %0d",
           2 * sources.size(), one_bank_starts, bank_margin);
  lat_report("latency_paced");
endtask
