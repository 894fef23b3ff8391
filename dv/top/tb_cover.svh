// ============================================================================
// tb_cover.svh : cover points of the test plan
// ============================================================================

// Pins are sampled on the clock edge as the link models sample them. Events
// that need the model's view of a packet are looked at one edge later, once
// the link models have passed them to the scoreboard, and every cover reads a
// one-cycle flag, so a cover counts two edges after its event.

// ----------------------------------------------------------------------------
// Pin history
// ----------------------------------------------------------------------------
typedef struct {
  int     port;
  flit_t  flit;
  longint time_stamp;
} pin_event_t;

// Spans of sleep entry: from the request rise to the acknowledge or the fall
typedef struct {
  longint start;
  longint stop;
} entry_span_t;

pin_event_t  cover_heads_out            [$];
pin_event_t  cover_heads_in             [$];
logic        cover_req_prev             [P];
logic        cover_ack_prev             [P];
bit          cover_ack_seen             [P];
entry_span_t cover_entries              [P]      [     $];
int          cover_credits              [P]      [NumVcs];
int          cover_flow_port            [string];
longint      cover_flow_time            [string];
bit          cover_candidates           [int]    [     P];
bit          cover_live_at_reset = 1'b0;
bit          cover_reset_seen = 1'b0;
bit          cover_apb_in_access = 1'b0;
logic        cover_irq_prev = 1'b0;

// One-cycle flags read by the cover properties. They start at zero, because
// a random initial value would count as a hit at the first edge.
logic        cover_race_same = 1'b0;
logic        cover_race_next = 1'b0;
logic        cover_swap_flow = 1'b0;
logic        cover_nonmin_full = 1'b0;
logic        cover_wake_in_entry = 1'b0;
logic        cover_ecc_header = 1'b0;
logic        cover_ecc_single = 1'b0;
logic        cover_ecc_data = 1'b0;
logic        cover_overlong = 1'b0;
logic        cover_malformed = 1'b0;
logic        cover_route_miss = 1'b0;
logic        cover_diverted = 1'b0;
logic        cover_level_raise = 1'b0;
logic        cover_withdraw = 1'b0;
logic        cover_ack_at_fall = 1'b0;
logic        cover_wake_asleep = 1'b0;
logic        cover_core_reset = 1'b0;
logic        cover_apb_reset = 1'b0;
logic        cover_irq = 1'b0;

function automatic longint cover_cycle(longint time_stamp);
  return time_stamp / ClkPeriod;
endfunction

// Swaps that had ended before a time
function automatic int cover_swaps_done(longint time_stamp);
  int count = 0;
  foreach (env.swap_end[s]) begin
    if (env.swap_end[s] >= 0 && env.swap_end[s] < time_stamp) count++;
  end
  return count;
endfunction

// Packet whose head left on a port at a time; a rebuilt header carries no id
function automatic elh_tb_packet cover_packet_out(pin_event_t head);
  int id;
  id = int'(head.flit.data[IdLsb+:32]);
  if (env.pkts.exists(
          id
      ) && env.pkts[id].delivered_head && env.pkts[id].t_out == head.time_stamp &&
          env.pkts[id].out_port == head.port)
    return env.pkts[id];
  if (!(head.flit.tail && head.flit.poison)) return null;
  foreach (env.pkts[key]) begin
    if (env.pkts[key].delivered_head && env.pkts[key].t_out == head.time_stamp &&
        env.pkts[key].out_port == head.port)
      return env.pkts[key];
  end
  return null;
endfunction

// Ports that a diverted packet to a group may take under one table version
function automatic void cover_candidate_ports(int version, int group, output bit ports[P]);
  int key;
  key = version * NumGroups + group;
  if (!cover_candidates.exists(key)) begin
    for (int p = 0; p < P; p++) begin
      cover_candidates[key][p] = 1'b0;
      if (env.role[p] != RoleLocal && env.role[p] != RoleGlobal) continue;
      for (int g = 0; g < NumGroups && !cover_candidates[key][p]; g++) begin
        if (g != env.own_group && g != group && env.leads_to(version, p, g))
          cover_candidates[key][p] = 1'b1;
      end
    end
  end
  ports = cover_candidates[key];
endfunction

// ----------------------------------------------------------------------------
// Corner cases at the egress
// ----------------------------------------------------------------------------
// Header of a packet met against the sleep entry of the port it left on
function automatic void cover_sleep_timing(elh_tb_packet pkt, inout bit same, inout bit next,
                                           inout bit in_entry);
  longint taken;
  taken = cover_cycle(pkt.t_in);
  foreach (cover_entries[pkt.out_port][s]) begin
    if (taken == cover_entries[pkt.out_port][s].start) same = 1'b1;
    if (taken == cover_entries[pkt.out_port][s].start + 1) next = 1'b1;
    if (taken >= cover_entries[pkt.out_port][s].start + 2 &&
        (cover_entries[pkt.out_port][s].stop < 0 || taken < cover_entries[pkt.out_port][s].stop))
      in_entry = 1'b1;
  end
endfunction

// Consecutive packets of one flow on either side of a swap, on different ports
function automatic bit cover_flow_moved(elh_tb_packet pkt);
  hdr_t  hdr;
  string flow;
  bit    moved;
  hdr   = hdr_t'(pkt.taken[0].data[HdrWidth-1:0]);
  flow  = $sformatf("%0d/%0d/%0d/%0d/%0d", pkt.src, pkt.in_vc, hdr.group, hdr.router, hdr.endpoint);
  moved = 1'b0;
  if (cover_flow_port.exists(flow))
    moved = cover_flow_port[flow] != pkt.out_port && cover_swaps_done(
        pkt.t_in
    ) > cover_swaps_done(
        cover_flow_time[flow]
    );
  cover_flow_port[flow] = pkt.out_port;
  cover_flow_time[flow] = pkt.t_in;
  return moved;
endfunction

// ----------------------------------------------------------------------------
// Non-minimal VCs full
// ----------------------------------------------------------------------------
function automatic bit cover_vc_full(int port, int vc);
  return !credit_ok(cover_credits[port], vc, FarDepth);
endfunction

// A waiting eligible packet finds its minimal VC without credit and every VC
// that a diverted route could take full as well
function automatic bit cover_all_full();
  bit     any_full;
  bit     ports    [P];
  bit     blocked;
  hdr_t   hdr;
  route_t minimal;
  int     version;
  any_full = 1'b0;
  for (int p = 0; p < P && !any_full; p++) begin
    for (int v = 0; v < NumVcs; v++) any_full |= cover_vc_full(p, v);
  end
  if (!any_full || env.versions.size() == 0) return 1'b0;
  version = env.versions.size() - 1;
  foreach (env.live[id]) begin
    if (!env.live[id].head_taken || env.live[id].delivered_head || env.live[id].malformed) continue;
    if (!env.eligible(env.live[id].src, env.live[id].in_vc, env.live[id].taken[0].data)) continue;
    minimal = env.route(version, env.live[id].in_vc, env.live[id].taken[0].data);
    if (minimal.kind != RouteOk || !cover_vc_full(minimal.port, minimal.vc)) continue;
    hdr = hdr_t'(env.live[id].taken[0].data[HdrWidth-1:0]);
    cover_candidate_ports(version, int'(hdr.group), ports);
    blocked = 1'b1;
    for (int p = 0; p < P && blocked; p++) begin
      if (ports[p] && p != minimal.port)
        blocked = cover_vc_full(p, env.diverted_vc(env.live[id].src, env.live[id].in_vc, p));
    end
    if (blocked) return 1'b1;
  end
  return 1'b0;
endfunction

// ----------------------------------------------------------------------------
// Sampling
// ----------------------------------------------------------------------------
always @(negedge rst_n) begin
  cover_reset_seen = 1'b1;
end

// The resets at time zero find the bus lines still random, so they are skipped
always @(negedge presetn) begin
  if ($time > 10 * ClkPeriod) cover_apb_in_access = psel === 1'b1;
end

always @(posedge clk) begin
  bit           race_same;
  bit           race_next;
  bit           in_entry;
  bit           swap_flow;
  bit           ecc_header;
  bit           ecc_single;
  bit           ecc_data;
  bit           overlong;
  bit           malformed;
  bit           route_miss;
  bit           diverted;
  bit           level_raise;
  bit           withdraw;
  bit           ack_at_fall;
  bit           wake_asleep;
  route_t       route;
  elh_tb_packet pkt;
  longint       now;
  now         = cover_cycle($time);
  race_same   = 1'b0;
  race_next   = 1'b0;
  in_entry    = 1'b0;
  swap_flow   = 1'b0;
  ecc_header  = 1'b0;
  ecc_single  = 1'b0;
  ecc_data    = 1'b0;
  overlong    = 1'b0;
  malformed   = 1'b0;
  route_miss  = 1'b0;
  diverted    = 1'b0;
  level_raise = 1'b0;
  withdraw    = 1'b0;
  ack_at_fall = 1'b0;
  wake_asleep = 1'b0;

  if (env != null && rst_n) begin

    // Heads that left at the last edge, now seen by the scoreboard
    foreach (cover_heads_out[i]) begin
      pkt = cover_packet_out(cover_heads_out[i]);
      if (pkt == null) continue;
      cover_sleep_timing(pkt, race_same, race_next, in_entry);
      swap_flow |= cover_flow_moved(pkt);
      ecc_header |= pkt.ecc_kind == EccDouble && pkt.ecc_index == 0 &&
          cover_heads_out[i].flit.tail && cover_heads_out[i].flit.poison;
      ecc_single |= pkt.ecc_kind == EccSingle;
      ecc_data |= pkt.ecc_kind == EccDouble && pkt.ecc_index > 0;
      overlong |= pkt.overlong;
      diverted |= pkt.diverted;
      level_raise |= pkt.out_vc % NumLevels > pkt.in_vc % NumLevels;
    end

    // Heads taken at the last edge, now seen by the ingress model
    foreach (cover_heads_in[i]) begin
      if (!env.pkts.exists(int'(cover_heads_in[i].flit.data[IdLsb+:32]))) continue;
      pkt = env.pkts[int'(cover_heads_in[i].flit.data[IdLsb+:32])];
      malformed |= pkt.malformed;
      if (pkt.malformed || env.versions.size() == 0) continue;
      route = env.route(env.versions.size() - 1, pkt.in_vc, pkt.taken[0].data);
      route_miss |= route.kind == RouteMiss;
    end
  end
  cover_heads_out.delete();
  cover_heads_in.delete();

  // Pins at this edge
  for (int p = 0; p < P; p++) begin
    if (!rst_n) begin
      cover_req_prev[p] = 1'b0;
      cover_ack_prev[p] = 1'b0;
      cover_ack_seen[p] = 1'b0;
      foreach (cover_credits[p][v]) cover_credits[p][v] = 0;
      continue;
    end
    if (out_valid[p] && out_ready[p]) begin
      cover_credits[p][int'(out_flit[p].vc)]++;
      if (out_flit[p].head) cover_heads_out.push_back('{p, out_flit[p], $time});
    end
    if (out_crd_valid[p]) cover_credits[p][int'(out_crd_vc[p])]--;
    if (in_valid[p] && in_ready[p] && in_flit[p].head)
      cover_heads_in.push_back('{p, in_flit[p], $time});

    if (out_sleep_req[p] && !cover_req_prev[p]) begin
      cover_entries[p].push_back('{now, -1});
      if (cover_entries[p].size() > 8) void'(cover_entries[p].pop_front());
      cover_ack_seen[p] = 1'b0;
    end
    if (out_sleep_ack[p] && !cover_ack_prev[p]) begin
      cover_ack_seen[p] = 1'b1;
      if (cover_entries[p].size() > 0 && cover_entries[p][$].stop < 0)
        cover_entries[p][$].stop = now;
      ack_at_fall |= !out_sleep_req[p] && cover_req_prev[p];
    end
    if (!out_sleep_req[p] && cover_req_prev[p]) begin
      if (cover_entries[p].size() > 0 && cover_entries[p][$].stop < 0)
        cover_entries[p][$].stop = now;
      withdraw |= !cover_ack_seen[p] && !out_sleep_ack[p];
      wake_asleep |= cover_ack_prev[p];
    end
    cover_req_prev[p] = out_sleep_req[p];
    cover_ack_prev[p] = out_sleep_ack[p];
  end

  // Resets: the core under traffic, the APB bus inside an access
  cover_core_reset <= cover_reset_seen && cover_live_at_reset;
  cover_apb_reset  <= cover_apb_in_access;
  cover_reset_seen = 1'b0;
  cover_apb_in_access = 1'b0;
  cover_live_at_reset = 1'b0;
  if (env != null && rst_n) begin
    foreach (env.live[id]) begin
      if (env.live[id].head_taken && !env.live[id].delivered_head) cover_live_at_reset = 1'b1;
    end
  end

  cover_irq <= irq && !cover_irq_prev;
  cover_irq_prev = irq;
  cover_race_same     <= race_same;
  cover_race_next     <= race_next;
  cover_wake_in_entry <= in_entry;
  cover_swap_flow     <= swap_flow;
  cover_nonmin_full   <= env != null && rst_n && cover_all_full();
  cover_ecc_header    <= ecc_header;
  cover_ecc_single    <= ecc_single;
  cover_ecc_data      <= ecc_data;
  cover_overlong      <= overlong;
  cover_malformed     <= malformed;
  cover_route_miss    <= route_miss;
  cover_diverted      <= diverted;
  cover_level_raise   <= level_raise;
  cover_withdraw      <= withdraw;
  cover_ack_at_fall   <= ack_at_fall;
  cover_wake_asleep   <= wake_asleep;
end

// ----------------------------------------------------------------------------
// Cover properties
// ----------------------------------------------------------------------------
c_sleep_race_same :
cover property (@(posedge clk) cover_race_same);
c_sleep_race_next :
cover property (@(posedge clk) cover_race_next);
c_swap_flow :
cover property (@(posedge clk) cover_swap_flow);
c_nonmin_full :
cover property (@(posedge clk) cover_nonmin_full);
c_wake_in_entry :
cover property (@(posedge clk) cover_wake_in_entry);
c_ecc_header :
cover property (@(posedge clk) cover_ecc_header);
c_ecc_single :
cover property (@(posedge clk) cover_ecc_single);
c_ecc_data :
cover property (@(posedge clk) cover_ecc_data);
c_overlong :
cover property (@(posedge clk) cover_overlong);
c_malformed :
cover property (@(posedge clk) cover_malformed);
c_route_miss :
cover property (@(posedge clk) cover_route_miss);
c_diverted :
cover property (@(posedge clk) cover_diverted);
c_level_raise :
cover property (@(posedge clk) cover_level_raise);
c_withdraw :
cover property (@(posedge clk) cover_withdraw);
c_ack_at_fall :
cover property (@(posedge clk) cover_ack_at_fall);
c_wake_asleep :
cover property (@(posedge clk) cover_wake_asleep);
c_core_reset :
cover property (@(posedge clk) cover_core_reset);
c_apb_reset :
cover property (@(posedge clk) cover_apb_reset);
c_irq :
cover property (@(posedge clk) cover_irq);
