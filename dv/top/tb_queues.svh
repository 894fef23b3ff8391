// ============================================================================
// tb_queues.svh : head-of-line blocking in input queues and row buffers
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int QueueWarmup = 1500;
localparam int QueueWindow = 3000;
localparam int QueueWholeCycles = 3000;
localparam int QueueSources = 4;

// Rates are checked against 80 % of the rate without blocking, which leaves
// room for arbitration gaps and for the wait of each packet for its tail
localparam int QueueBoundPercent = 80;

// The slow port drains an eighth of line rate
localparam int QueueSlowDen = 8 * ReadyDen;

// Far buffer of the slow port filled before the traffic, 360 flits of 377
// that one output VC may take, so its queue backs up within a few packets
localparam int QueuePrefillSources = 2;
localparam int QueuePrefillPackets = 20;

// Flits of one input VC that fit between the input buffer and the egress
// pins toward one port: its row-buffer share, the column buffer, the egress
// FIFO and eight pipeline stages. More slow flits inside the router than
// this leave some in the input queue.
localparam int QueueDownstream = 1 + RowDepth - NumVcs + Cfg.col_buf_depth +
    Cfg.egress_fifo_depth + 8;

localparam int KindSlow = 0;
localparam int KindFast = 1;
localparam int KindOrdered = 2;
localparam int NumKinds = 3;

// ----------------------------------------------------------------------------
// Sources
// ----------------------------------------------------------------------------
// Each source sends on one input VC. Slow packets go first whenever the slow
// budget has room, and the other packets follow a fixed rotation of output
// ports within their own budget. A budget counts the flits generated and not
// yet delivered, so the slow flits never fill the input buffer.
int           queue_count;
int           queue_port         [QueueSources];
int           queue_vc           [QueueSources];
int           queue_slow_port;
int           queue_slow_len;
int           queue_slow_budget  [QueueSources];
int           queue_other_min;
int           queue_other_max;
int           queue_other_budget;
int           queue_rotation     [QueueSources] [       $];
bit           queue_ordered      [QueueSources] [       $];
int           queue_next         [QueueSources];
int           queue_next_len     [QueueSources];
dest_t        queue_order_dest;
elh_tb_packet queue_live         [QueueSources] [NumKinds] [$];
elh_tb_packet queue_all          [QueueSources] [NumKinds] [$];
int           queue_kind         [int];

// Flits taken and sent per input port and kind, in total and in the window
bit           queue_window;
longint       queue_in_total     [           P] [NumKinds];
longint       queue_out_total    [           P] [NumKinds];
longint       queue_in_window    [           P] [NumKinds];
longint       queue_out_window   [           P] [NumKinds];
longint       queue_out_port     [           P] [       P];
longint       queue_tail_cycle   [int];

always @(posedge clk) begin
  int id;
  int kind;
  int src;
  for (int p = 0; p < P; p++) begin
    if (in_valid[p] && in_ready[p]) begin
      id = int'(in_flit[p].data[IdLsb+:32]);
      if (queue_kind.exists(id)) begin
        kind = queue_kind[id];
        queue_in_total[p][kind]++;
        if (queue_window) queue_in_window[p][kind]++;
        if (in_flit[p].tail) queue_tail_cycle[id] = $time / ClkPeriod;
      end
    end
    if (out_valid[p] && out_ready[p]) begin
      id  = int'(out_flit[p].data[IdLsb+:32]);
      src = int'(out_flit[p].data[SrcLsb+:8]);
      if (queue_kind.exists(id) && src < P) begin
        kind = queue_kind[id];
        queue_out_total[src][kind]++;
        if (queue_window) begin
          queue_out_window[src][kind]++;
          queue_out_port[src][p]++;
        end
      end
    end
  end
end

task automatic queue_reset();
  queue_window = 1'b0;
  queue_count  = 0;
  for (int s = 0; s < QueueSources; s++) begin
    queue_rotation[s].delete();
    queue_ordered[s].delete();
    queue_next[s] = 0;
    for (int k = 0; k < NumKinds; k++) begin
      queue_live[s][k].delete();
      queue_all[s][k].delete();
    end
  end
  queue_kind.delete();
  queue_tail_cycle.delete();
  foreach (queue_in_total[p, k]) begin
    queue_in_total[p][k]   = 0;
    queue_out_total[p][k]  = 0;
    queue_in_window[p][k]  = 0;
    queue_out_window[p][k] = 0;
  end
  foreach (queue_out_port[p, o]) queue_out_port[p][o] = 0;
  queue_other_budget = 0;
endtask

task automatic queue_add_source(int port, int vc, int slow_budget);
  queue_port[queue_count]        = port;
  queue_vc[queue_count]          = vc;
  queue_slow_budget[queue_count] = slow_budget;
  queue_count++;
endtask

function automatic void queue_add_stream(int source, int port, bit ordered);
  queue_rotation[source].push_back(port);
  queue_ordered[source].push_back(ordered);
endfunction

// ----------------------------------------------------------------------------
// Ports and packets
// ----------------------------------------------------------------------------
// A destination in the own group is never offered a non-minimal candidate,
// so every packet of these tests leaves on the port it was sent to
function automatic bit queue_has_dest(int port);
  foreach (env.dests[port][i]) begin
    if (env.dests[port][i].group == env.own_group && !env.dests[port][i].nonmin) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic dest_t queue_dest(int port);
  dest_t choices[$];
  foreach (env.dests[port][i]) begin
    if (env.dests[port][i].group == env.own_group && !env.dests[port][i].nonmin)
      choices.push_back(env.dests[port][i]);
  end
  if (choices.size() == 0)
    env.fail($sformatf("port %0d has no destination in the own group", port));
  return choices[$urandom%choices.size()];
endfunction

// Output ports that keep the input level: endpoint and local ports with a
// destination in the own group
function automatic bit queue_output(int port);
  return (env.role[port] == RoleEndpoint || env.role[port] == RoleLocal) && queue_has_dest(port);
endfunction

function automatic int queue_column(int port);
  return port % T;
endfunction

function automatic elh_tb_packet queue_packet(int source, int kind, int port, int len);
  logic [DataW-1:0] bits;
  dest_t dest;
  elh_tb_packet pkt;
  dest = kind == KindOrdered ? queue_order_dest : queue_dest(port);
  bits = env.header_data(dest, queue_vc[source] / NumLevels);
  bits[HdrOrderedBit] = kind == KindOrdered;
  pkt = env.make_packet(queue_port[source], queue_vc[source], bits, len);
  queue_kind[pkt.id] = kind;
  queue_live[source][kind].push_back(pkt);
  queue_all[source][kind].push_back(pkt);
  return pkt;
endfunction

// Flits of one kind generated and not yet delivered
function automatic int queue_held(int source, int kind);
  int held;
  int index;
  held  = 0;
  index = 0;
  while (index < queue_live[source][kind].size()) begin
    if (queue_live[source][kind][index].done) begin
      queue_live[source][kind].delete(index);
    end else begin
      held += queue_live[source][kind][index].sent.size();
      if (queue_live[source][kind][index].delivered_head)
        held -= queue_live[source][kind][index].next_index;
      index++;
    end
  end
  return held;
endfunction

function automatic void queue_generate();
  int held;
  int slot;
  int kind;
  for (int s = 0; s < queue_count; s++) begin
    if (queue_slow_budget[s] > 0) begin
      held = queue_held(s, KindSlow);
      while (held + queue_slow_len <= queue_slow_budget[s]) begin
        void'(queue_packet(s, KindSlow, queue_slow_port, queue_slow_len));
        held += queue_slow_len;
      end
    end
    if (queue_rotation[s].size() == 0) continue;
    held = queue_held(s, KindFast) + queue_held(s, KindOrdered);
    if (queue_next_len[s] == 0)
      queue_next_len[s] = env.rand_range(queue_other_min, queue_other_max);
    while (held + queue_next_len[s] <= queue_other_budget) begin
      slot = queue_next[s];
      kind = queue_ordered[s][slot] ? KindOrdered : KindFast;
      void'(queue_packet(s, kind, queue_rotation[s][slot], queue_next_len[s]));
      held += queue_next_len[s];
      queue_next[s]     = (slot + 1) % queue_rotation[s].size();
      queue_next_len[s] = env.rand_range(queue_other_min, queue_other_max);
    end
  end
endfunction

// Slow flits of a source between its ingress and the egress pins
function automatic int queue_slow_inside(int source);
  return int'(queue_in_total[queue_port[source]][KindSlow] -
      queue_out_total[queue_port[source]][KindSlow]);
endfunction

// ----------------------------------------------------------------------------
// Slow port
// ----------------------------------------------------------------------------
// The prefill runs with the far buffer's drain stopped and out_ready high in
// every cycle, then the drain is set to an eighth of line rate. The sources
// are other ports, each at the lowest level its role allows.
task automatic queue_slow_start(int slow, bit excluded[P]);
  int sources[$];
  int level;
  elh_tb_packet sent[$];
  for (int p = 0; p < P && sources.size() < QueuePrefillSources; p++) begin
    if (env.role[p] == RoleUnused || excluded[p] || p == slow) continue;
    sources.push_back(p);
  end
  if (sources.size() == 0) env.fail("no port left to fill the slow port's far buffer");
  env.drain_num[slow] = 0;
  env.ready_num[slow] = 1;
  env.ready_den[slow] = 1;
  foreach (sources[i]) begin
    level = env.role[sources[i]] == RoleGlobal ? 1 : 0;
    for (int n = 0; n < QueuePrefillPackets; n++) begin
      sent.push_back(queue_packet_plain(sources[i], level, slow));
    end
  end
  foreach (sent[i]) wait_done(sent[i], 20000);
  env.ready_num[slow] = ReadyNum;
  env.ready_den[slow] = ReadyDen;
  env.drain_num[slow] = ReadyNum;
  env.drain_den[slow] = QueueSlowDen;
  $display("slow port %0d: far buffer filled from %0d ports, drain %0d/%0d", slow, sources.size(),
           ReadyNum, QueueSlowDen);
endtask

function automatic elh_tb_packet queue_packet_plain(int src, int level, int port);
  logic [DataW-1:0] bits;
  bits = env.header_data(queue_dest(port), 0);
  bits[HdrOrderedBit] = 1'b0;
  return env.make_packet(src, level, bits, MaxPacketFlits);
endfunction

task automatic queue_slow_stop(int slow);
  env.drain_num[slow] = 1;
  env.drain_den[slow] = 1;
  wait_quiet(40000);
endtask

// ----------------------------------------------------------------------------
// Traffic phases
// ----------------------------------------------------------------------------
task automatic queue_run(int cycles);
  repeat (cycles) begin
    @(posedge clk);
    queue_generate();
  end
endtask

task automatic queue_measure();
  queue_run(QueueWarmup);
  queue_window = 1'b1;
  queue_run(QueueWindow);
  queue_window = 1'b0;
endtask

// Flits the input link of one source can carry in the window beside the slow
// flits it took
function automatic real queue_capacity(int source);
  return real'(QueueWindow) * real'(ReadyNum) / real'(ReadyDen) -
      real'(queue_in_window[queue_port[source]][KindSlow]);
endfunction

// Every packet of every source delivered whole
function automatic void queue_check_delivered(string name);
  elh_tb_packet pkt;
  int count;
  count = 0;
  for (int s = 0; s < queue_count; s++) begin
    for (int k = 0; k < NumKinds; k++) begin
      foreach (queue_all[s][k][i]) begin
        pkt = queue_all[s][k][i];
        if (!pkt.done || pkt.taken.size() != pkt.sent.size())
          env.fail(
              $sformatf(
              "%s: packet %0d from port %0d to port %0d lost", name, pkt.id, pkt.src, pkt.out_port
              ));
        count++;
      end
      if (queue_out_total[queue_port[s]][k] != queue_in_total[queue_port[s]][k])
        env.fail($sformatf(
                 "%s: port %0d took %0d flits of kind %0d and sent %0d",
                 name,
                 queue_port[s],
                 queue_in_total[queue_port[s]][k],
                 k,
                 queue_out_total[queue_port[s]][k]
                 ));
    end
  end
  $display("%s: %0d packets delivered", name, count);
endfunction

// ----------------------------------------------------------------------------
// Ordered flow beside a slow column
// ----------------------------------------------------------------------------
// One source sends an ordered flow to one destination, and unordered packets
// of the same VC to a fast and a slow port, each port in a tile column of its
// own. Two ordered packets follow each unordered fast one, all of four flits,
// so without blocking the ordered flow takes two thirds of what the link
// carries beside the slow flits.
task automatic test_ordered_share();
  int local_ports[$];
  int outputs[$];
  int src;
  int slow;
  int fast;
  int order_port;
  bit excluded[P];
  bit used_column[T];
  real capacity;
  real percent;
  longint last_out;
  elh_tb_packet pkt;
  boot_awake();
  set_line_rate();
  queue_reset();
  ports_of(RoleLocal, local_ports);
  src = local_ports[$urandom%local_ports.size()];
  for (int p = 0; p < P; p++) if (p != src && queue_output(p)) outputs.push_back(p);
  outputs.shuffle();
  foreach (used_column[c]) used_column[c] = 1'b0;
  slow       = -1;
  fast       = -1;
  order_port = -1;
  foreach (outputs[i]) begin
    if (used_column[queue_column(outputs[i])]) continue;
    used_column[queue_column(outputs[i])] = 1'b1;
    if (order_port < 0) order_port = outputs[i];
    else if (slow < 0) slow = outputs[i];
    else if (fast < 0) fast = outputs[i];
  end
  if (fast < 0) env.fail("no three tile columns with an endpoint or local port");
  $display("ordered_share: port %0d, ordered flow to %0d, fast %0d, slow %0d", src, order_port,
           fast, slow);

  foreach (excluded[p]) excluded[p] = p == src;
  queue_slow_start(slow, excluded);
  queue_add_source(src, env.rand_range(0, 1) * NumLevels, 64);
  queue_order_dest   = queue_dest(order_port);
  queue_slow_port    = slow;
  queue_slow_len     = 4;
  queue_other_min    = 4;
  queue_other_max    = 4;
  queue_other_budget = 64;
  queue_add_stream(0, order_port, 1'b1);
  queue_add_stream(0, order_port, 1'b1);
  queue_add_stream(0, fast, 1'b0);
  queue_measure();

  capacity = queue_capacity(0) * 2.0 / 3.0;
  percent  = 100.0 * real'(queue_out_window[src][KindOrdered]) / capacity;
  $display("MEASURE ordered_share_percent %0.2f bound %0d", percent, QueueBoundPercent);
  $display("MEASURE ordered_share_flits ordered %0d fast %0d slow %0d taken slow %0d",
           queue_out_window[src][KindOrdered], queue_out_window[src][KindFast],
           queue_out_window[src][KindSlow], queue_in_window[src][KindSlow]);
  queue_slow_stop(slow);
  queue_check_delivered("ordered_share");

  // Ordered packets in their order of ingress
  last_out = -1;
  foreach (queue_all[0][KindOrdered][i]) begin
    pkt = queue_all[0][KindOrdered][i];
    if (pkt.out_port != order_port || (i > 0 && pkt.t_out <= last_out))
      env.fail($sformatf(
               "ordered packet %0d (seq %0d) left on port %0d at %0t, the one before at %0t",
               pkt.id,
               pkt.seq,
               pkt.out_port,
               pkt.t_out,
               last_out
               ));
    last_out = pkt.t_out;
  end
  if (queue_all[0][KindOrdered].size() < 20)
    env.fail($sformatf("only %0d ordered packets sent", queue_all[0][KindOrdered].size()));
  if (percent < real'(QueueBoundPercent))
    env.fail(
        $sformatf(
        "ordered flow at %0.2f%% of its share of the link, bound %0d%%", percent, QueueBoundPercent
        ));
endtask

// ----------------------------------------------------------------------------
// Column queues of one input VC
// ----------------------------------------------------------------------------
// One source sends packets of one VC to a slow port and to one fast port in
// every other tile column. Without blocking the fast packets take what the
// link carries beside the slow flits. A second phase at a third of line rate
// checks that a fast packet leaves the input buffer only once its tail is in,
// while slow flits of its VC wait there.
task automatic test_column_block();
  int local_ports[$];
  int outputs[$];
  int src;
  int slow;
  int fast_ports[$];
  bit excluded[P];
  bit used_column[T];
  real percent;
  longint unwatched;
  int watched_from;
  elh_tb_packet watched[$];
  longint tail_cycle;
  longint head_cycle;
  int checked;
  int early;
  string early_text;
  elh_tb_packet pkt;
  boot_awake();
  set_line_rate();
  queue_reset();
  ports_of(RoleLocal, local_ports);
  src = local_ports[$urandom%local_ports.size()];
  for (int p = 0; p < P; p++) if (p != src && queue_output(p)) outputs.push_back(p);
  outputs.shuffle();
  slow = outputs[0];
  foreach (used_column[c]) used_column[c] = c == queue_column(slow);
  foreach (outputs[i]) begin
    if (used_column[queue_column(outputs[i])]) continue;
    used_column[queue_column(outputs[i])] = 1'b1;
    fast_ports.push_back(outputs[i]);
  end
  if (fast_ports.size() == 0) env.fail("no endpoint or local port outside the slow column");
  $display("column_block: port %0d, slow %0d, fast %0d ports from %0d", src, slow,
           fast_ports.size(), fast_ports[0]);

  foreach (excluded[p]) excluded[p] = p == src;
  queue_slow_start(slow, excluded);
  queue_add_source(src, env.rand_range(0, 1) * NumLevels, 64);
  queue_slow_port    = slow;
  queue_slow_len     = 4;
  queue_other_min    = 1;
  queue_other_max    = MaxPacketFlits;
  queue_other_budget = 64;
  foreach (fast_ports[i]) queue_add_stream(0, fast_ports[i], 1'b0);
  queue_measure();
  percent = 100.0 * real'(queue_out_window[src][KindFast]) / queue_capacity(0);
  $display("MEASURE column_block_fast_percent %0.2f bound %0d", percent, QueueBoundPercent);
  $display("MEASURE column_block_flits fast %0d slow %0d taken slow %0d",
           queue_out_window[src][KindFast], queue_out_window[src][KindSlow],
           queue_in_window[src][KindSlow]);

  // Whole packets only past the waiting slow flits
  env.inject_num[src] = ReadyNum;
  env.inject_den[src] = 3 * ReadyDen;
  queue_other_min     = MaxPacketFlits;
  queue_other_max     = MaxPacketFlits;
  queue_other_budget  = 2 * MaxPacketFlits;
  queue_next_len[0]   = MaxPacketFlits;
  watched_from        = queue_all[0][KindFast].size();
  unwatched           = $time / ClkPeriod;
  checked             = 0;
  early               = 0;
  repeat (QueueWholeCycles) begin
    @(posedge clk);
    queue_generate();
    if (queue_slow_inside(0) <= QueueDownstream) unwatched = $time / ClkPeriod;
    while (watched_from < queue_all[0][KindFast].size()) begin
      watched.push_back(queue_all[0][KindFast][watched_from]);
      watched_from++;
    end
    for (int i = watched.size() - 1; i >= 0; i--) begin
      pkt = watched[i];
      if (!pkt.delivered_head) continue;
      watched.delete(i);
      if (pkt.t_in / ClkPeriod <= unwatched) continue;
      checked++;
      head_cycle = pkt.t_out / ClkPeriod;
      tail_cycle = queue_tail_cycle.exists(pkt.id) ? queue_tail_cycle[pkt.id] : head_cycle + 1;
      if (head_cycle <= tail_cycle) begin
        if (early == 0)
          early_text = $sformatf(
              "packet %0d head out in cycle %0d, tail in at %0d", pkt.id, head_cycle, tail_cycle
          );
        early++;
      end
    end
  end
  $display("MEASURE column_block_whole_checked %0d early %0d", checked, early);
  env.inject_num[src] = ReadyNum;
  env.inject_den[src] = ReadyDen;
  queue_slow_stop(slow);
  queue_check_delivered("column_block");

  if (early != 0)
    env.fail($sformatf("%0d packets left the input buffer before their tail, %s", early, early_text
             ));
  if (percent < real'(QueueBoundPercent))
    env.fail($sformatf(
             "fast flits at %0.2f%% of what the link carries beside the slow flits, bound %0d%%",
             percent,
             QueueBoundPercent
             ));
  if (checked < 10)
    env.fail($sformatf("only %0d packets left while the slow queue held flits", checked));
endtask

// ----------------------------------------------------------------------------
// Row buffer passing
// ----------------------------------------------------------------------------
// The ports of one tile row send to two ports of one tile column in other
// rows, one of them slow. One port of the row, a global one where the row has
// one, sends only slow packets and keeps the slow port's column buffer full,
// so the slow packets of the others wait at the heads of their row-buffer
// lists. Each other port sends on VC 0 with at most six slow flits and twelve
// others in flight, in packets of one to three flits, so a fast packet always
// fits beside the slow flits in the nine row-buffer entries of its VC. Two or
// three of them offer the fast port more than its line rate, so without
// blocking it runs at line rate.
task automatic test_row_pass();
  int rows[$];
  int columns[$];
  int inputs[$];
  int outputs[$];
  int row;
  int column;
  int filler;
  int slow;
  int fast;
  bit excluded[P];
  real percent;
  real slow_inside;
  longint fast_flits;
  longint slow_flits;
  bit found;
  boot_awake();
  set_line_rate();
  queue_reset();
  for (int r = 0; r < T; r++) rows.push_back(r);
  for (int c = 0; c < T; c++) columns.push_back(c);
  rows.shuffle();
  columns.shuffle();
  found = 1'b0;
  foreach (rows[i]) begin
    foreach (columns[j]) begin
      if (found) continue;
      row    = rows[i];
      column = columns[j];
      filler = -1;
      inputs.delete();
      outputs.delete();
      for (int k = 0; k < T; k++) begin
        if (env.role[row*T+k] == RoleGlobal && filler < 0) filler = row * T + k;
        if (env.role[row*T+k] == RoleEndpoint || env.role[row*T+k] == RoleLocal)
          inputs.push_back(row * T + k);
        if (k != row && queue_output(k * T + column)) outputs.push_back(k * T + column);
      end
      if (filler < 0 && inputs.size() > 2) filler = inputs.pop_back();
      while (inputs.size() > QueueSources - 1) void'(inputs.pop_back());
      found = filler >= 0 && inputs.size() >= 2 && outputs.size() >= 2;
    end
  end
  if (!found) env.fail("no tile row with three sources and column with two ports");
  outputs.shuffle();
  slow = outputs[0];
  fast = outputs[1];
  $display("row_pass: row %0d, %0d inputs from %0d, filler %0d, column %0d, slow %0d, fast %0d",
           row, inputs.size(), inputs[0], filler, column, slow, fast);

  foreach (excluded[p]) excluded[p] = p / T == row;
  queue_slow_start(slow, excluded);
  foreach (inputs[i]) begin
    queue_add_source(inputs[i], 0, 6);
    queue_add_stream(i, fast, 1'b0);
  end
  queue_add_source(filler, env.role[filler] == RoleGlobal ? 1 : 0, 40);
  queue_slow_port    = slow;
  queue_slow_len     = 3;
  queue_other_min    = 1;
  queue_other_max    = 3;
  queue_other_budget = 12;
  queue_run(QueueWarmup);
  queue_window = 1'b1;
  slow_inside  = 0.0;
  repeat (QueueWindow) begin
    @(posedge clk);
    queue_generate();
    foreach (inputs[i]) slow_inside += real'(queue_slow_inside(i));
  end
  queue_window = 1'b0;
  fast_flits   = 0;
  slow_flits   = 0;
  foreach (inputs[i]) begin
    fast_flits += queue_out_port[inputs[i]][fast];
    slow_flits += queue_out_port[inputs[i]][slow];
  end
  percent = 100.0 * real'(fast_flits) * real'(ReadyDen) / (real'(QueueWindow) * real'(ReadyNum));
  $display("MEASURE row_pass_fast_percent %0.2f bound %0d", percent, QueueBoundPercent);
  $display("MEASURE row_pass_slow_flits inside %0.1f sent %0d, filler sent %0d",
           slow_inside / real'(QueueWindow), slow_flits, queue_out_port[filler][slow]);
  queue_slow_stop(slow);
  queue_check_delivered("row_pass");

  if (percent < real'(QueueBoundPercent))
    env.fail($sformatf(
             "fast port %0d at %0.2f%% of line rate beside slow port %0d, bound %0d%%",
             fast,
             percent,
             slow,
             QueueBoundPercent
             ));
endtask

`include "dv/top/tb_credits.svh"

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_queue_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ordered_share":  test_ordered_share();
    "column_block":   test_column_block();
    "row_pass":       test_row_pass();
    "reserved_pass":  test_reserved_pass();
    "reserved_dbe":   test_reserved_dbe();
    "reserved_reset": test_reserved_reset();
    default:          found = 1'b0;
  endcase
endtask
