// ============================================================================
// tb_credits.svh : packet credits toward the row buffer
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int CreditsFillPackets = 4;
localparam int CreditsSettle = 300;
localparam int CreditsWait = 400;
localparam int CreditsHoldPackets = 6;
localparam int CreditsTrainPackets = 30;
localparam int CreditsResetRounds = 3;
localparam int CreditsWarmup = 1500;
localparam int CreditsWindow = 4000;
localparam int CreditsPortPercent = 90;

// Entries one input VC may take in a row buffer: its reserved entry and the
// whole shared part
localparam int CreditsVcEntries = RowDepth - NumVcs + 1;

// ----------------------------------------------------------------------------
// Port plan
// ----------------------------------------------------------------------------
// Source and filler share a tile row, so the filler can keep the column
// buffer of the slow port fed from that row full. The slow and fast ports
// share one tile column, and the hold port sits in another.
typedef struct {
  int src;
  int filler;
  int slow;
  int fast;
  int hold;
  int column;
} credits_plan_t;

function automatic bit credits_source(int port);
  return env.role[port] == RoleEndpoint || env.role[port] == RoleLocal;
endfunction

function automatic credits_plan_t credits_pick();
  credits_plan_t plan;
  int rows[$];
  int columns[$];
  int sources[$];
  int outputs[$];
  int others[$];
  int row;
  for (int r = 0; r < T; r++) rows.push_back(r);
  for (int c = 0; c < T; c++) columns.push_back(c);
  rows.shuffle();
  columns.shuffle();
  foreach (rows[i]) begin
    row = rows[i];
    sources.delete();
    for (int k = 0; k < T; k++) if (credits_source(row * T + k)) sources.push_back(row * T + k);
    if (sources.size() < 2) continue;
    sources.shuffle();
    foreach (columns[j]) begin
      outputs.delete();
      others.delete();
      for (int p = 0; p < P; p++) begin
        if (p == sources[0] || p == sources[1] || !queue_output(p)) continue;
        if (queue_column(p) == columns[j]) outputs.push_back(p);
        else others.push_back(p);
      end
      if (outputs.size() < 2 || others.size() == 0) continue;
      outputs.shuffle();
      plan.src    = sources[0];
      plan.filler = sources[1];
      plan.slow   = outputs[0];
      plan.fast   = outputs[1];
      plan.hold   = others[$urandom%others.size()];
      plan.column = columns[j];
      return plan;
    end
  end
  env.fail("no tile row with two sources beside a column with two output ports");
  return plan;
endfunction

// ----------------------------------------------------------------------------
// Packets and pin times
// ----------------------------------------------------------------------------
bit     credits_watch     [int];
longint credits_tail_in   [int];
longint credits_tail_out  [int];
bit     credits_window;
longint credits_taken     [P];
longint credits_long_tail;

always @(posedge clk) begin
  int id;
  for (int p = 0; p < P && env != null; p++) begin
    if (in_valid[p] && in_ready[p]) begin
      id = int'(in_flit[p].data[IdLsb+:32]);
      if (credits_window) credits_taken[p]++;
      if (in_flit[p].tail && credits_watch.exists(id)) credits_tail_in[id] = $time / ClkPeriod;
      if (in_flit[p].tail && env.pkts.exists(id) && env.pkts[id].sent.size() == MaxPacketFlits)
        credits_long_tail = $time / ClkPeriod;
    end
    if (out_valid[p] && out_ready[p] && out_flit[p].tail) begin
      id = int'(out_flit[p].data[IdLsb+:32]);
      if (credits_watch.exists(id)) credits_tail_out[id] = $time / ClkPeriod;
    end
  end
end

function automatic elh_tb_packet credits_packet(int src, int vc, int port, int len,
                                                bit push = 1'b1);
  logic [DataW-1:0] bits;
  elh_tb_packet pkt;
  bits = env.header_data(queue_dest(port), vc / NumLevels);
  bits[HdrOrderedBit] = 1'b0;
  pkt = env.make_packet(src, vc, bits, len, push);
  credits_watch[pkt.id] = 1'b1;
  return pkt;
endfunction

task automatic credits_taken_whole(elh_tb_packet pkt, int count, string what);
  int waited;
  waited = 0;
  while (pkt.taken.size() < count) begin
    @(negedge clk);
    waited++;
    if (waited > 3000)
      env.fail($sformatf(
               "%s: packet %0d has %0d of %0d flits taken", what, pkt.id, pkt.taken.size(), count));
  end
endtask

// The head must leave within the zero-load latency counted from the cycle
// after its tail was taken, and the tail no slower than line rate behind it
task automatic credits_expect_pass(elh_tb_packet pkt, string what);
  longint head_out;
  longint tail_in;
  int     head_limit;
  int     limit;
  int     waited;
  credits_taken_whole(pkt, pkt.sent.size(), what);
  waited = 0;
  while (!pkt.done) begin
    @(negedge clk);
    waited++;
    if (waited > CreditsWait)
      env.fail($sformatf(
               "%s: packet %0d of %0d flits not delivered in %0d cycles",
               what,
               pkt.id,
               pkt.sent.size(),
               CreditsWait
               ));
  end
  head_out = pkt.t_out / ClkPeriod;
  tail_in = credits_tail_in[pkt.id];
  head_limit = LatencyLimit + 1;
  limit = LatencyLimit + 3 + ((pkt.sent.size() - 1) * ReadyDen + ReadyNum - 1) / ReadyNum;
  if (head_out - tail_in > longint'(head_limit))
    env.fail($sformatf(
             "%s: packet %0d head out %0d cycles after its tail was taken, bound %0d",
             what,
             pkt.id,
             head_out - tail_in,
             head_limit
             ));
  if (credits_tail_out[pkt.id] - tail_in > longint'(limit))
    env.fail($sformatf(
             "%s: packet %0d tail out %0d cycles after its tail was taken, bound %0d",
             what,
             pkt.id,
             credits_tail_out[pkt.id] - tail_in,
             limit
             ));
  $display("%s: packet %0d of %0d flits, head out %0d and tail out %0d cycles after tail in", what,
           pkt.id, pkt.sent.size(), head_out - tail_in, credits_tail_out[pkt.id] - tail_in);
endtask

task automatic credits_expect_wait(elh_tb_packet pkt, string what);
  credits_taken_whole(pkt, pkt.sent.size(), what);
  run_cycles(CreditsWait);
  if (pkt.delivered_head)
    env.fail($sformatf(
             "%s: packet %0d of %0d flits left while its credits were not free",
             what,
             pkt.id,
             pkt.sent.size()
             ));
  $display("%s: packet %0d of %0d flits still waits after %0d cycles", what, pkt.id,
           pkt.sent.size(), CreditsWait);
endtask

// ----------------------------------------------------------------------------
// Row buffer held by a slow port
// ----------------------------------------------------------------------------
// The filler fills the slow port's egress FIFO and its column buffer share
// from the source's tile row on output VC slow_vc, then the source places
// held flits of slow_vc in its own row buffer toward the column. Those flits
// stay there until the slow port is released.
task automatic credits_hold_row(credits_plan_t plan, int slow_vc, int held,
                                output elh_tb_packet slow_pkt);
  elh_tb_packet filler[$];
  env.ready_hold[plan.slow] = 1'b1;
  for (int k = 0; k < CreditsFillPackets; k++)
    filler.push_back(credits_packet(plan.filler, slow_vc, plan.slow, MaxPacketFlits));
  foreach (filler[k]) credits_taken_whole(filler[k], MaxPacketFlits, "filler");
  run_cycles(CreditsSettle);
  slow_pkt = credits_packet(plan.src, slow_vc, plan.slow, held);
  credits_taken_whole(slow_pkt, held, "slow packet");
  run_cycles(60);
endtask

task automatic credits_release(credits_plan_t plan, elh_tb_packet slow_pkt, string what);
  if (slow_pkt.delivered_head)
    env.fail($sformatf("%s: packet %0d left the held slow port %0d", what, slow_pkt.id, plan.slow));
  env.ready_hold[plan.slow] = 1'b0;
  wait_quiet(20000);
endtask

// One probe from the source to the fast port beside held flits in the row
// buffer. Entries free for the probe's VC decide the outcome.
task automatic credits_case(credits_plan_t plan, int slow_vc, int held, int probe_vc, int len,
                            bit pass, string what);
  elh_tb_packet slow_pkt;
  elh_tb_packet probe;
  credits_hold_row(plan, slow_vc, held, slow_pkt);
  probe = credits_packet(plan.src, probe_vc, plan.fast, len);
  if (pass) credits_expect_pass(probe, what);
  else credits_expect_wait(probe, what);
  credits_release(plan, slow_pkt, what);
  if (!probe.done || probe.taken.size() != len)
    env.fail($sformatf("%s: packet %0d not delivered whole after the release", what, probe.id));
endtask

// The largest packet that passes held flits of its own VC, and one flit more
task automatic credits_boundary(credits_plan_t plan, int vc, string what);
  int fits;
  fits = CreditsVcEntries - 4;
  credits_case(plan, vc, fits, vc, 4, 1'b1, {what, ", 4 flits beside the most that fit"});
  credits_case(plan, vc, fits + 1, vc, 4, 1'b0, {what, ", 4 flits beside one flit more"});
endtask

// A train on one VC toward the fast port, which must keep up with line rate
task automatic credits_train(credits_plan_t plan, int vc, string what);
  elh_tb_packet train[$];
  longint first_in;
  longint last_out;
  int limit;
  int flits;
  flits = CreditsTrainPackets * MaxPacketFlits;
  for (int k = 0; k < CreditsTrainPackets; k++)
    train.push_back(credits_packet(plan.src, vc, plan.fast, MaxPacketFlits));
  wait_all(train, 20000, "train");
  first_in = train[0].t_in / ClkPeriod;
  last_out = credits_tail_out[train[$].id];
  limit = (flits * ReadyDen + ReadyNum - 1) / ReadyNum + 2 * LatencyLimit;
  $display("MEASURE credits_train_cycles %0d for %0d flits, bound %0d", last_out - first_in, flits,
           limit);
  if (last_out - first_in > longint'(limit))
    env.fail($sformatf(
             "%s: %0d flits on vc %0d took %0d cycles, line rate bound %0d",
             what,
             flits,
             vc,
             last_out - first_in,
             limit
             ));
  wait_quiet(5000);
endtask

// ----------------------------------------------------------------------------
// Packets passing a slow port
// ----------------------------------------------------------------------------
task automatic test_reserved_pass();
  credits_plan_t plan;
  int vc;
  int other;
  boot_awake();
  env.interleave = 1'b0;
  plan  = credits_pick();
  vc    = env.rand_range(0, 1) * NumLevels;
  other = vc ^ NumLevels;
  $display("reserved_pass: source %0d, filler %0d, column %0d, slow %0d, fast %0d, vc %0d",
           plan.src, plan.filler, plan.column, plan.slow, plan.fast, vc);

  // A 4-flit packet fits beside five held flits of its VC, not beside six
  credits_boundary(plan, vc, "reserved_pass");

  // A 9-flit packet needs every entry of its VC, so one held flit of the
  // same VC stops it and one held flit of another VC does not
  credits_case(plan, vc, 1, vc, MaxPacketFlits, 1'b0,
               "reserved_pass, 9 flits beside one of its vc");
  credits_case(plan, other, 1, vc, MaxPacketFlits, 1'b1,
               "reserved_pass, 9 flits beside one of another vc");
endtask

// ----------------------------------------------------------------------------
// Double-bit errors in reserved packets
// ----------------------------------------------------------------------------
// The hold port's queue of the VC keeps flits in the input buffer, so the
// target is appended and waits as an open packet. Its tail then closes it,
// and with the column empty it is granted under packet credits. A packet held
// on its row credits instead would get them back one at a time and could be
// sent flit by flit.
task automatic credits_dbe_case(credits_plan_t plan, int vc, int len, int index, string what);
  elh_tb_packet stuck[$];
  elh_tb_packet target;
  elh_tb_packet next;
  elh_tb_packet delivered[$];
  int bank;
  int addr;
  env.ready_hold[plan.hold] = 1'b1;
  for (int k = 0; k < CreditsHoldPackets; k++)
    stuck.push_back(credits_packet(plan.src, vc, plan.hold, 8));
  foreach (stuck[k]) credits_taken_whole(stuck[k], 8, what);
  run_cycles(CreditsSettle);

  target = credits_packet(plan.src, vc, plan.fast, len, 1'b0);
  for (int i = 0; i < len - 1; i++) env.tx_q[plan.src][vc].push_back(target.sent[i]);
  credits_taken_whole(target, len - 1, what);
  run_cycles(20);
  if (index < len - 1) inject_fault(target, EccDouble, index, bank, addr);
  env.tx_q[plan.src][vc].push_back(target.sent[len-1]);
  next = credits_packet(plan.src, vc, plan.fast, 4);

  // The tail is written two cycles after it is taken and read no earlier
  // than len - 1 cycles after the packet closes, four cycles after it is taken
  credits_taken_whole(target, len, what);
  if (index == len - 1) begin
    run_cycles(3);
    inject_fault(target, EccDouble, index, bank, addr);
  end
  delivered.push_back(target);
  delivered.push_back(next);
  wait_all(delivered, CreditsWait, what);
  foreach (stuck[k]) begin
    if (stuck[k].delivered_head)
      env.fail($sformatf("%s: packet %0d left the held port %0d", what, stuck[k].id, plan.hold));
  end
  $display("%s: packet %0d of %0d flits, error on flit %0d in bank %0d, delivered beside %0d held",
           what, target.id, len, index, bank, stuck.size());
  env.ready_hold[plan.hold] = 1'b0;
  wait_quiet(20000);
endtask

task automatic test_reserved_dbe();
  credits_plan_t plan;
  int vc;
  boot_awake();
  env.interleave = 1'b0;
  plan = credits_pick();
  vc = env.rand_range(0, 1) * NumLevels;
  $display("reserved_dbe: source %0d, hold %0d, column %0d, fast %0d, slow %0d, vc %0d", plan.src,
           plan.hold, plan.column, plan.fast, plan.slow, vc);
  credits_dbe_case(plan, vc, MaxPacketFlits, 0, "reserved_dbe, header");
  credits_dbe_case(plan, vc, MaxPacketFlits, env.rand_range(1, MaxPacketFlits - 2),
                   "reserved_dbe, middle flit");
  credits_dbe_case(plan, vc, MaxPacketFlits, MaxPacketFlits - 1, "reserved_dbe, last flit");
  credits_dbe_case(plan, vc, 2, 0, "reserved_dbe, header of 2 flits");

  // Credits of the column back at rest: the boundary and the line rate hold
  credits_boundary(plan, vc, "reserved_dbe");
  credits_train(plan, vc, "reserved_dbe");
endtask

// ----------------------------------------------------------------------------
// Core reset under reserved packets
// ----------------------------------------------------------------------------
// Each reset falls 4 to 10 cycles after a 9-flit tail was taken, while that
// packet can be streaming under packet credits
task automatic test_reserved_reset();
  longint seen;
  real offered;
  real accepted;
  real port_percent;
  int active;
  boot_awake();
  env.interleave  = 1'b1;
  env.gen_len_min = 4;
  env.gen_len_max = MaxPacketFlits;
  set_line_rate();
  for (int round = 0; round < CreditsResetRounds; round++) begin
    generate_all(1'b1);
    run_cycles(env.rand_range(600, 1500));
    seen = credits_long_tail;
    while (credits_long_tail == seen) @(negedge clk);
    run_cycles(env.rand_range(4, 10));
    generate_all(1'b0);
    core_reset_async(env.rand_range(4, 40));
    wait_core_ready();
    read_build();
    program_router();
    set_line_rate();
    for (int p = 0; p < P; p++) reg_expect(commit_addr(p), 32'h0, "COMMIT after core reset");
    $display("reserved_reset: round %0d, reset at cycle %0d", round, $time / ClkPeriod);
  end

  // Uniform 4-flit traffic at line rate from every port
  env.gen_len_min = 4;
  env.gen_len_max = 4;
  generate_all(1'b1);
  run_cycles(CreditsWarmup);
  foreach (credits_taken[p]) credits_taken[p] = 0;
  credits_window = 1'b1;
  env.window_on  = 1'b1;
  run_cycles(CreditsWindow);
  env.window_on  = 1'b0;
  credits_window = 1'b0;
  generate_all(1'b0);
  active   = env.active_count();
  offered  = real'(active) * real'(CreditsWindow) * real'(ReadyNum) / real'(ReadyDen);
  accepted = 100.0 * real'(env.flits_out_window) / offered;
  $display("MEASURE reserved_reset_throughput_percent %0.2f", accepted);
  for (int p = 0; p < P; p++) begin
    if (env.role[p] == RoleUnused) continue;
    port_percent = 100.0 * real'(credits_taken[p]) * real'(ReadyDen) /
        (real'(CreditsWindow) * real'(ReadyNum));
    $display("MEASURE reserved_reset_port %0d taken_percent %0.2f", p, port_percent);
    if (port_percent < real'(CreditsPortPercent))
      env.fail($sformatf(
               "port %0d takes %0.2f%% of line rate after the resets, bound %0d%%",
               p,
               port_percent,
               CreditsPortPercent
               ));
  end
  wait_quiet(40000);
  if (accepted < 95.0)
    env.fail($sformatf("accepted throughput %0.2f%% after the resets, target 95%%", accepted));
endtask
