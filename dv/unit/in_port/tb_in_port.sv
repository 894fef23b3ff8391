// ============================================================================
// tb_in_port.sv : input port and route stage unit testbench
// ============================================================================

module tb_in_port;

  import elh_pkg::*;
  import tb_in_port_pkg::*;

  typedef flit_default_t flit_t;
  typedef iflit_default_t iflit_t;

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------
  localparam int unsigned ClaimedLatency = 5;
  localparam int unsigned LatencyLimit = 5;
  localparam longint SweepLimit = longint'(G) - 1 + 8;
  localparam longint ReadLimit = 20000;
  localparam longint DrainLimit = 40000;
  localparam int unsigned TableSize = 1 << TableIdxWidth;

  // Line rate is ten flits in seventeen cycles
  localparam int LineNum = 10;
  localparam int LineDen = 17;
  localparam real ShutdownTarget = 0.60;
  localparam int GroupEntries = int'(G) - 1;

  // Fixed group-table entries, one route per tile column, then an invalid
  // entry and a global port for the level error
  localparam int ProbeIndex = 0;
  localparam int InvalidIndex = int'(T);
  localparam int GlobalIndex = int'(T) + 1;
  localparam int FreeIndex = int'(T) + 2;
  localparam int UnusedPort = int'(P) - 1;

  // --------------------------------------------------------------------------
  // Clock, reset, DUT
  // --------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;

  logic                          in_valid;
  logic                          in_ready;
  flit_t                         in_flit;
  crd_t                          crd;
  own_cfg_t                      own;
  port_cfg_t                     port_cfg    [P];
  tbl_wr_t                       tbl_wr;
  logic                          tbl_swap;
  tbl_rd_req_t                   tbl_rd_req;
  tbl_rd_rsp_t                   tbl_rd_rsp;
  logic                          copy_busy;
  logic                          sweep_busy;
  logic        [   NumBanks-1:0] bank_awake;
  status_t                       status      [P];
  adapt_cfg_t                    adapt_cfg;
  status_t                       status_first[P];
  port_cost_t                    cost        [P];
  pwr_cfg_t                      pwr_cfg;
  logic        [GlobalSlots-1:0] class_awake;
  sel_t                          sel;
  sel_t                          commit_sel;
  sel_t                          release_sel;
  logic                          restore_req;
  logic                          row_valid;
  iflit_t                        row_flit;
  crd_t                          row_crd     [T];
  in_event_t                     event_bits;
  in_scan_t                      scan;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  elh_in_port #(
      .Cfg    (Cfg),
      .flit_t (flit_t),
      .iflit_t(iflit_t),
      .Port   (Port)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_flit_i    (in_flit),
      .crd_o        (crd),
      .own_i        (own),
      .port_cfg_i   (port_cfg),
      .tbl_wr_i     (tbl_wr),
      .tbl_swap_i   (tbl_swap),
      .tbl_rd_req_i (tbl_rd_req),
      .tbl_rd_rsp_o (tbl_rd_rsp),
      .copy_busy_o  (copy_busy),
      .sweep_busy_o (sweep_busy),
      .cost_i       (cost),
      .pwr_cfg_i    (pwr_cfg),
      .class_awake_i(class_awake),
      .bank_awake_o (bank_awake),
      .sel_o        (sel),
      .commit_o     (commit_sel),
      .release_o    (release_sel),
      .restore_o    (restore_req),
      .row_valid_o  (row_valid),
      .row_flit_o   (row_flit),
      .row_crd_i    (row_crd),
      .event_o      (event_bits),
      .scan_o       (scan)
  );

  in_track #(
      .Cfg    (Cfg),
      .flit_t (flit_t),
      .iflit_t(iflit_t)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (dut.accept),
      .in_flit      (in_flit),
      .ingress_valid(dut.ingress_valid_q),
      .store        (dut.store),
      .store_tail   (dut.store_tail),
      .store_poison (dut.store_poison),
      .link_vc      (dut.link_vc),
      .link_col     (dut.link_col),
      .link_ptr     (dut.link_ptr_q),
      .cut          (dut.cut),
      .pop          (dut.pop),
      .pop_vc       (dut.pop_vc),
      .pop_col      (dut.pop_col),
      .pop_ptr      (dut.pop_ptr),
      .pop_discard  (dut.pop_discard),
      .count        (dut.count),
      .squash       (dut.squash),
      .uncorrected  (dut.ecc_uncorrected),
      .row_valid    (row_valid),
      .row_flit     (row_flit),
      .row_crd      (row_crd),
      .crd          (crd)
  );

  // --------------------------------------------------------------------------
  // Row credit probes
  // --------------------------------------------------------------------------
  logic [$clog2(RowDepth+1)-1:0] mirror_occ    [T][NumVcs];
  logic [$clog2(RowDepth+1)-1:0] mirror_restore[T][NumVcs];

  for (genvar c = 0; c < T; c++) begin : g_mirror_probe
    assign mirror_occ[c]     = dut.u_row_credit.g_column[c].occupancy;
    assign mirror_restore[c] = dut.u_row_credit.g_column[c].restore_q;
  end

  // Reserved grants seen, with the length the port took
  int     grant_count = 0;
  int     grant_length    [$];
  longint grant_cycle_q   [$];
  int     lock_stalls = 0;
  int     lock_grants = 0;
  int     lock_other = 0;

  always @(posedge clk) begin
    if (rst_n && dut.pop_reserve) begin
      grant_count++;
      grant_length.push_back(int'(dut.pop_length));
      grant_cycle_q.push_back(cycle);
    end

    // A locked queue is granted in every cycle in which its bank is not
    // written, and nothing else is granted while it waits
    if (rst_n && dut.u_queue.lock_q) begin
      if (dut.pop && !dut.pop_held) lock_other++;
      if (dut.pop) lock_grants++;
      else if (dut.write_busy_q[dut.u_queue.head_q[dut.u_queue.lock_queue_q].bank]) lock_stalls++;
      else
        fail($sformatf(
             "cycle %0d: locked queue %0d not granted with its bank free",
             cycle,
             dut.u_queue.lock_queue_q
             ));
    end
  end

  // --------------------------------------------------------------------------
  // Test knobs and random numbers
  // --------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  longint      cycle_limit;

  `include "dv/common/tb_random.svh"

  function automatic int rand_range(int low, int high);
    return low + rand_below(high - low + 1);
  endfunction

  function automatic void fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endfunction

  // --------------------------------------------------------------------------
  // Configuration seen by the port
  // --------------------------------------------------------------------------
  role_e port_role [P];
  int    status_backlog[P];
  bit    status_asleep[P];
  bit    status_full[P];
  int    own_group;
  int    own_router;

  always_comb begin
    own.own_group  = GroupWidth'(own_group);
    own.own_router = RouterWidth'(own_router);
    for (int p = 0; p < P; p++) begin
      port_cfg[p].role      = port_role[p];
      port_cfg[p].far_group = GroupWidth'(p);
      port_cfg[p].allowance = '0;
      status[p]             = '0;
      status[p].backlog     = BacklogWidth'(status_backlog[p]);
      status[p].sleep       = status_asleep[p] ? SleepAsleep : SleepAwake;
    end
  end

  // --------------------------------------------------------------------------
  // Cost broadcast
  // --------------------------------------------------------------------------
  // The status words pass the first stage of the status network, and the
  // second costs them with ADAPT of its own cycle.
  function automatic port_cost_t cost_of(status_t word, adapt_cfg_t settings, bit full);
    port_cost_t fields;
    int         queue;
    int         wake;
    int         margin;
    queue               = int'(word.backlog) + int'(settings.hint_weight) * int'(word.hint);
    margin              = int'(settings.divert_threshold);
    fields.awake        = word.sleep == SleepAwake && !word.shed;
    wake                = fields.awake ? 0 : int'(settings.wake_cost);
    fields.cost         = CostSumWidth'(queue + wake);
    fields.divert_limit = CostSumWidth'(2 * queue + wake + margin);
    fields.hold_limit   = fields.awake ? CostSumWidth'(queue + margin) : '1;
    fields.hold_clear   = queue < int'(settings.return_threshold) || !fields.awake;
    fields.restore      = queue + wake > int'(settings.wake_cost) + margin;
    fields.full         = full;
    return fields;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < P; p++) begin
        status_first[p] <= '0;
        cost[p]         <= PortCostReset;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        status_first[p] <= status[p];
        cost[p]         <= cost_of(status_first[p], adapt_cfg, status_full[p]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table model
  // --------------------------------------------------------------------------
  entry_t model_table [2][3][TableSize];
  bit     port_known  [2][3][TableSize];
  int     active_copy;
  longint swap_flip;
  int     swap_old;

  function automatic void clear_table_model();
    for (int copy = 0; copy < 2; copy++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int index = 0; index < TableSize; index++) begin
          model_table[copy][kind][index] = '0;
          port_known[copy][kind][index]  = 1'b0;
        end
      end
    end
    active_copy = 0;
    swap_flip   = -100;
    swap_old    = 0;
  endfunction

  function automatic bit usable(int port);
    return port < int'(P) && port_role[port] != RoleUnused;
  endfunction

  function automatic route_t route_of(data_t data, logic [VcWidth-1:0] vc, int copy);
    route_t result;
    hdr_t   header;
    entry_t entry;
    int     target;
    int     level;
    header      = header_of(data);
    result.kind = OutDeliver;
    result.port = -1;
    result.vc   = '0;
    result.data = rewrite_head(data, own_group);
    if (header_malformed(data, vc, port_role[Port])) begin
      result.kind = OutMalformed;
      return result;
    end

    target = (header.nonmin && int'(header.inter_group) != own_group) ?
        int'(header.inter_group) : int'(header.group);
    if (target >= int'(G)) fail("testbench: intermediate group outside the fabric");
    if (target != own_group) entry = model_table[copy][TableGroup][group_index(target, own_group)];
    else if (int'(header.router) != own_router)
      entry = model_table[copy][TableRouter][int'(header.router)];
    else entry = model_table[copy][TableEndpoint][int'(header.endpoint)];

    if (!entry.valid || !usable(int'(entry.port))) begin
      result.kind = OutMiss;
      return result;
    end
    level = int'(vc[1:0]) + ((port_role[int'(entry.port)] == RoleGlobal) ? 1 : 0);
    if (level > 3) begin
      result.kind = OutLevel;
      return result;
    end
    result.port = int'(entry.port);
    result.vc   = {vc[2], 2'(level)};
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus state
  // --------------------------------------------------------------------------
  typedef struct {
    flit_t flit;
    bit    forced;
    int    gap;
  } item_t;

  typedef struct {
    longint             due;
    logic [VcWidth-1:0] vc;
  } row_return_t;

  typedef enum int {
    OpWrite,
    OpSwap,
    OpRead
  } op_e;

  typedef struct {
    op_e    op;
    table_e kind;
    int     index;
    entry_t entry;
    bit     active;
  } op_t;

  typedef enum int {
    OpIdle,
    OpReading,
    OpSwapping
  } op_state_e;

  longint                     cycle;
  int                         link_occ           [  NumVcs];
  int                         row_occ            [       T] [NumVcs];
  bit                         row_hold           [       T];
  logic        [  NumVcs-1:0] row_hold_vc        [       T];
  int                         row_allow          [       T] [NumVcs];
  int                         row_delay_min;
  int                         row_delay_max;
  row_return_t                row_pending        [       T] [     $];
  int                         column_flits       [       T];
  int                         reserved_left      [       T] [NumVcs];
  int                         reserved_pkt       [       T] [NumVcs];
  int                         reserved_heads;
  int                         packet_length      [int];
  int                         seen_pkt;
  bit                         seen_failing;

  item_t                      script_q           [       $];
  bit                         present_ok;

  bit                         random_on;
  int                         random_rate;
  int                         random_packets;
  int                         random_len_min;
  int                         random_len_max;
  int                         random_cap;
  bit                         random_paced;
  int                         random_start_pm;
  int                         paced_vc;
  int                         pace;
  bit                         random_both;
  logic        [  NumVcs-1:0] random_vc_mask;
  logic        [       T-1:0] random_column_mask;
  flit_t                      random_pending     [  NumVcs] [     $];

  op_t                        op_q               [       $];
  op_state_e                  op_state;
  longint                     op_start;
  entry_t                     read_expect;
  bit                         read_port_known;
  bit                         copy_seen;

  bit                         in_reset;
  bit                         ready_seen;
  bit                         sweep_seen;
  longint                     release_cycle;
  int                         sweep_cycles;

  // --------------------------------------------------------------------------
  // Expectation state
  // --------------------------------------------------------------------------
  vc_state_t                  vc_state           [  NumVcs];
  expect_t                    expect_q           [  NumVcs] [     $];
  int                         next_packet;
  int                         serial;
  int                         events_expected    [ EvCount];
  int                         events_seen        [ EvCount];
  int                         ecc_bank_q         [       $];
  int                         ecc_addr_q         [       $];
  bit                         age_known;
  int                         age_offset;
  int                         packet_choice      [int];
  logic        [       T-1:0] packet_columns     [int];
  logic        [       T-1:0] packet_passed      [int];
  int                         packet_column      [int];
  longint                     packet_closed      [int];
  int                         last_latency;
  int                         divert_port        [int];
  logic        [ VcWidth-1:0] divert_vc          [int];
  int                         diverted;
  int                         eligible_seen;
  int                         sel_count          [int];
  int                         worst_latency;
  int                         max_queue;
  longint                     shut_bank_cycles;
  longint                     shut_window_cycles;
  bit                         shut_counting;
  logic        [NumBanks-1:0] awake_prev;
  int                         free_prev          [NumBanks];
  int                         port_flits         [       P];
  int                         flits_in;
  int                         flits_out;
  int                         offset_vc;
  longint                     grant_cycle;
  int                         offset_seen        [       4];
  int                         offset_cut         [       4];
  int                         cut_squashed;

  // Committed flits: commits due in ingress order, committed flits that
  // the model expects to be dropped, and sums per output port since the
  // last reset
  typedef struct {
    int     pkt;
    int     index;
    longint arrived;
    longint cycle;
  } release_seen_t;
  commit_t       commit_due     [$];
  commit_t       drop_due       [$];
  release_seen_t release_log    [$];
  int            commit_port    [int];
  int            route_port     [int];
  int            route_alt      [int];
  bit            route_open     [int];
  longint        fail_row       [int];
  int            commits_to     [P];
  int            releases_to    [P];
  int            row_to         [P];
  int            commits_total;
  int            releases_total;

  // Eligible heads seen on the row bus while choice_watch is set
  typedef struct {
    longint taken;
    bit     diverted;
  } choice_seen_t;
  choice_seen_t choice_q         [$];
  bit           choice_watch;
  int           lag_diverted = 0;
  int           lag_heads = 0;

  // --------------------------------------------------------------------------
  // Data and packet construction
  // --------------------------------------------------------------------------
  function automatic data_t random_data();
    data_t data;
    for (int i = 0; i < int'(DataW); i += 32) data[i+:32] = rand32();
    data[DataW-1-:SerialW] = SerialW'(serial);
    serial++;
    return data;
  endfunction

  function automatic data_t head_data(int group, int router, int endpoint, bit tclass, bit ordered,
                                      bit nonmin, int inter_group);
    data_t data;
    hdr_t  header;
    data               = random_data();
    header             = header_of(data);
    header.group       = GroupWidth'(group);
    header.router      = RouterWidth'(router);
    header.endpoint    = EndpointWidth'(endpoint);
    header.tclass      = tclass;
    header.ordered     = ordered;
    header.nonmin      = nonmin;
    header.inter_group = GroupWidth'(inter_group);
    data[HdrWidth-1:0] = header;
    return data;
  endfunction

  function automatic int other_group();
    int group;
    group = rand_below(int'(G) - 1);
    return (group >= own_group) ? group + 1 : group;
  endfunction

  // Head routed by the fixed group-table entry of one tile column
  function automatic data_t probe_head(int column, int vc);
    return head_data(
        (own_group + 1 + ProbeIndex + column) % int'(G),
        rand_below(
            int'(R)
        ),
        rand_below(
            int'(E)
        ),
        vc[2],
        rand32() % 2 == 1,
        1'b0,
        rand_below(
            int'(G))
    );
  endfunction

  function automatic flit_t make_flit(int vc, bit head, bit tail, data_t data);
    flit_t flit;
    flit.vc     = VcWidth'(vc);
    flit.head   = head;
    flit.tail   = tail;
    flit.poison = 1'b0;
    flit.data   = data;
    return flit;
  endfunction

  function automatic void queue_flit(flit_t flit, bit forced = 1'b0, int gap = 0);
    item_t item;
    item.flit = flit;
    item.forced = forced;
    item.gap = gap;
    script_q.push_back(item);
  endfunction

  // Packet of the given length, flits recorded in flits[] for later lookup
  function automatic void build_packet(int vc, data_t head, int length, output flit_t flits[$]);
    flits.delete();
    for (int i = 0; i < length; i++) begin
      flits.push_back(make_flit(vc, i == 0, i == length - 1, (i == 0) ? head : random_data()));
    end
  endfunction

  function automatic void queue_packet(int vc, data_t head, int length);
    flit_t flits[$];
    build_packet(vc, head, length, flits);
    foreach (flits[i]) queue_flit(flits[i]);
  endfunction

  // Random header that both copies deliver when random_both is set
  function automatic data_t deliverable_head(int vc);
    data_t  data;
    route_t route;
    route_t other;
    int     kind;
    int     group;
    int     router;
    int     endpoint;
    bit     nonmin;
    int     inter_group;
    for (int tries = 0; tries < 500; tries++) begin
      kind        = rand_below(100);
      router      = rand_below(int'(R));
      endpoint    = rand_below(int'(E));
      group       = other_group();
      nonmin      = 1'b0;
      inter_group = rand_below(int'(G));
      if (kind >= 50 && kind < 75) begin
        group = own_group;
        if (R > 1) while (router == own_router) router = rand_below(int'(R));
      end else if (kind >= 75) begin
        group  = own_group;
        router = own_router;
      end
      if (chance(25)) begin
        nonmin = 1'b1;
        if (chance(50)) inter_group = own_group;
      end
      data  = head_data(group, router, endpoint, vc[2], chance(30), nonmin, inter_group);
      route = route_of(data, VcWidth'(vc), active_copy);
      if (route.kind != OutDeliver) continue;
      if (!random_column_mask[route.port%T]) continue;
      if (random_both) begin
        other = route_of(data, VcWidth'(vc), active_copy ^ 1);
        if (other.kind != OutDeliver || !random_column_mask[other.port%T]) continue;
      end
      return data;
    end
    fail($sformatf("testbench: no deliverable destination for VC %0d", vc));
    return '0;
  endfunction

  function automatic void generate_packet(int vc);
    flit_t flits[$];
    build_packet(vc, deliverable_head(vc), rand_range(random_len_min, random_len_max), flits);
    if (chance(6)) flits[flits.size()-1].poison = 1'b1;
    foreach (flits[i]) random_pending[vc].push_back(flits[i]);
  endfunction

  // --------------------------------------------------------------------------
  // Ingress model
  // --------------------------------------------------------------------------
  function automatic void push_expect(int vc, bit head, bit tail, logic poison, bit poison_any,
                                      data_t data);
    expect_t item;
    item.pkt        = vc_state[vc].pkt;
    item.index      = vc_state[vc].count - 1;
    item.port       = vc_state[vc].port;
    item.vc         = vc_state[vc].vc;
    item.alt        = vc_state[vc].alt;
    item.alt_port   = vc_state[vc].alt_port;
    item.alt_vc     = vc_state[vc].alt_vc;
    item.head       = head;
    item.tail       = tail;
    item.poison     = poison;
    item.poison_any = poison_any;
    item.data_any   = 1'b0;
    item.data       = data;
    item.taken      = vc_state[vc].taken;
    item.arrived    = cycle;
    item.eligible   = vc_state[vc].eligible && head;
    item.rebuilt    = 1'b0;
    item.failing    = 1'b0;
    expect_q[vc].push_back(item);
  endfunction

  // A flit of a routable packet reaches the link stage three cycles after
  // ingress and shows on commit_o in the cycle after that.
  function automatic void expect_commit(int vc, bit dropped);
    commit_t item;
    item.due     = cycle + 4;
    item.pkt     = vc_state[vc].pkt;
    item.index   = vc_state[vc].count - 1;
    item.arrived = cycle;
    commit_due.push_back(item);
    if (dropped) drop_due.push_back(item);
  endfunction

  // A header taken up to three cycles before the swap edge may be routed by
  // either copy, so both routes are kept for it.
  function automatic route_t head_route(flit_t flit, output bit alt, output route_t other);
    route_t route;
    alt   = 1'b0;
    other = '{kind: OutDeliver, port: -1, vc: '0, data: '0};
    if (cycle >= swap_flip - 3 && cycle <= swap_flip) begin
      route = route_of(flit.data, flit.vc, swap_old);
      other = route_of(flit.data, flit.vc, swap_old ^ 1);
      if (route.kind != other.kind) fail("testbench: header in the swap window with two outcomes");
      alt = route.port != other.port || route.vc != other.vc;
    end else begin
      route = route_of(flit.data, flit.vc, active_copy);
    end
    return route;
  endfunction

  function automatic void take_head(flit_t flit);
    int     vc;
    bit     alt;
    route_t route;
    route_t other;
    vc                     = int'(flit.vc);
    route                  = head_route(flit, alt, other);
    vc_state[vc]           = '{default: 0};
    vc_state[vc].open      = !flit.tail;
    vc_state[vc].count     = 1;
    vc_state[vc].pkt       = next_packet;
    vc_state[vc].port      = route.port;
    vc_state[vc].vc        = route.vc;
    vc_state[vc].alt       = alt;
    vc_state[vc].alt_port  = other.port;
    vc_state[vc].alt_vc    = other.vc;
    vc_state[vc].taken     = cycle;
    vc_state[vc].eligible  = route.kind == OutDeliver && divert_eligible(flit.data, flit.vc);
    vc_state[vc].discard   = route.kind != OutDeliver;
    vc_state[vc].committed = route.kind == OutDeliver;
    if (route.kind == OutDeliver) begin
      route_port[next_packet] = route.port;
      route_alt[next_packet]  = alt ? other.port : route.port;
      route_open[next_packet] = vc_state[vc].eligible;
      expect_commit(vc, 1'b0);

      // Columns the packet may take, all of them for a head that may divert
      packet_columns[next_packet] = T'(1) << (route.port % int'(T));
      if (alt) packet_columns[next_packet][other.port%int'(T)] = 1'b1;
      if (vc_state[vc].eligible) packet_columns[next_packet] = '1;
      packet_passed[next_packet] = '0;
    end
    if (flit.tail) begin
      packet_closed[next_packet] = cycle;
      packet_length[next_packet] = 1;
    end
    next_packet++;
    case (route.kind)
      OutMalformed: events_expected[EvMalformed]++;
      OutMiss:      events_expected[EvRouteMiss]++;
      OutLevel:     events_expected[EvLevel]++;
      default:      push_expect(vc, 1'b1, flit.tail, flit.poison, 1'b0, route.data);
    endcase
  endfunction

  function automatic void take_flit(flit_t flit, bit credit);
    int vc;
    vc = int'(flit.vc);
    flits_in++;

    // No credit for the flit
    if (!credit) begin
      events_expected[EvNoCredit]++;
      if (!flit.head && vc_state[vc].open) begin
        if (flit.tail) vc_state[vc].tail_lost = 1'b1;
        else vc_state[vc].poison_tail = 1'b1;
      end
      return;
    end

    // Head
    if (flit.head) begin
      if (vc_state[vc].open) events_expected[EvMalformed]++;
      else take_head(flit);
      return;
    end

    // Body and tail
    if (!vc_state[vc].open) begin
      events_expected[EvHeadless]++;
      return;
    end
    if (vc_state[vc].overlong) begin
      if (flit.tail) vc_state[vc].open = 1'b0;
      return;
    end
    vc_state[vc].count++;
    if (flit.tail || vc_state[vc].count == MaxPacketFlits) begin
      packet_closed[vc_state[vc].pkt] = cycle;
      packet_length[vc_state[vc].pkt] = vc_state[vc].count;
    end
    if (vc_state[vc].discard) begin
      // The rest of a packet cut by a double-bit error is committed and
      // dropped, up to its ninth flit.
      if (vc_state[vc].committed && vc_state[vc].count <= int'(MaxPacketFlits))
        expect_commit(vc, 1'b1);
      if (flit.tail) vc_state[vc].open = 1'b0;
      return;
    end
    if (vc_state[vc].count == MaxPacketFlits && !flit.tail) begin
      events_expected[EvOverlong]++;
      push_expect(vc, 1'b0, 1'b1, 1'b1, 1'b0, flit.data);
      expect_commit(vc, 1'b0);
      vc_state[vc].overlong = 1'b1;
      return;
    end
    push_expect(vc, 1'b0, flit.tail,
                flit.poison | (flit.tail & (vc_state[vc].poison_tail | vc_state[vc].tail_lost)),
                1'b0, flit.data);
    expect_commit(vc, 1'b0);
    if (flit.tail) vc_state[vc].open = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Row bus check
  // --------------------------------------------------------------------------
  function automatic string describe(iflit_t seen);
    return $sformatf(
        "port %0d vc %0d in_vc %0d head %0b tail %0b poison %0b data %h",
        seen.out_port,
        seen.flit.vc,
        seen.in_vc,
        seen.flit.head,
        seen.flit.tail,
        seen.flit.poison,
        seen.flit.data
    );
  endfunction

  // Eligibility for a non-minimal route, from the header as it arrived
  function automatic bit divert_eligible(data_t data, logic [VcWidth-1:0] vc);
    hdr_t header;
    header = header_of(data);
    return Cfg.en_nonminimal && vc[LevelWidth-1:0] == '0 && !header.nonmin && !header.ordered &&
        int'(header.group) != own_group &&
        (port_role[Port] == RoleEndpoint || port_role[Port] == RoleLocal);
  endfunction

  // A diverted head must name a legal candidate and differ from the header
  // that arrived only in the nonmin bit and inter_group
  function automatic void accept_divert(expect_t item, iflit_t seen);
    hdr_t  arrived;
    hdr_t  left;
    data_t expected;
    int    inter;
    int    port;
    int    level;
    bit    by_table;
    bit    by_global;
    role_e role;
    arrived = header_of(item.data);
    left    = header_of(seen.flit.data);
    inter   = int'(left.inter_group);
    port    = int'(seen.out_port);
    role    = port_role[port];
    if (!left.nonmin) fail($sformatf("cycle %0d: diverted head without nonmin", cycle));
    if (inter == int'(arrived.group) || inter == own_group || inter >= int'(G))
      fail($sformatf(
           "cycle %0d: diverted through group %0d, destination %0d, own %0d",
           cycle,
           inter,
           arrived.group,
           own_group
           ));
    by_table = 1'b0;
    for (int copy = 0; copy < 2; copy++) begin
      if (model_table[copy][TableGroup][group_index(
              inter, own_group
          )].valid && int'(model_table[copy][TableGroup][group_index(
              inter, own_group
          )].port) == port)
        by_table = 1'b1;
    end
    by_global = role == RoleGlobal && int'(port_cfg[port].far_group) == inter;
    if (!by_table && !by_global)
      fail($sformatf(
           "cycle %0d: port %0d is no candidate for intermediate group %0d", cycle, port, inter));
    level = (role == RoleGlobal ? 1 : 0) +
        ((port_role[Port] == RoleLocal && role == RoleLocal) ? 1 : 0);
    if (seen.flit.vc !== {item.vc[VcWidth-1], LevelWidth'(level)})
      fail($sformatf(
           "cycle %0d: diverted head on VC %0d to a %s port", cycle, seen.flit.vc, role.name()));
    expected = item.rebuilt ? rebuild_head(item.data) : item.data;
    expected[HdrNonminBit] = 1'b1;
    expected[HdrInterLsb+:GroupWidth] = GroupWidth'(inter);
    if (seen.flit.data !== expected)
      fail($sformatf(
           "cycle %0d: diverted head data %h, expected %h", cycle, seen.flit.data, expected));
  endfunction

  // A head as it may leave: a diverted head differs only in nonmin and
  // inter_group
  function automatic bit same_head(expect_t item, iflit_t seen);
    data_t expected;
    data_t left;
    if (!seen.flit.head || !item.head) return 1'b0;
    expected                          = item.data;
    left                              = seen.flit.data;
    expected[HdrNonminBit]            = 1'b0;
    left[HdrNonminBit]                = 1'b0;
    expected[HdrInterLsb+:GroupWidth] = '0;
    left[HdrInterLsb+:GroupWidth]     = '0;
    return left === expected;
  endfunction

  // The flit owed next by queue (v, c), c the column of the seen flit. The
  // flits of one VC are kept in arrival order, and a packet belongs to the
  // column of its first flit seen. A packet whose column is still open is
  // taken when the seen flit is its head, and is otherwise known to have gone
  // to another column.
  function automatic int find_expect(int vc, iflit_t seen);
    int column;
    int pkt;
    column = int'(seen.out_port) % int'(T);
    foreach (expect_q[vc][i]) begin
      pkt = expect_q[vc][i].pkt;
      if (packet_column.exists(pkt)) begin
        if (packet_column[pkt] == column) return i;
        continue;
      end
      if (!packet_columns.exists(pkt))
        fail($sformatf("testbench: packet %0d without columns", pkt));
      if (!packet_columns[pkt][column]) begin
        if (packet_passed[pkt][column] && same_head(expect_q[vc][i], seen))
          fail($sformatf(
               "cycle %0d: packet %0d leaves for column %0d after younger flits of VC %0d: %s",
               cycle,
               pkt,
               column,
               vc,
               describe(
                   seen
               )
               ));
        continue;
      end
      if (packet_columns[pkt] == T'(1) << column || same_head(expect_q[vc][i], seen)) return i;
      packet_columns[pkt][column] = 1'b0;
      packet_passed[pkt][column]  = 1'b1;
      if (packet_columns[pkt] == '0)
        fail($sformatf(
             "cycle %0d: packet %0d of VC %0d passed in every column: %s",
             cycle,
             pkt,
             vc,
             describe(
                 seen
             )
             ));
    end
    return -1;
  endfunction

  function automatic void check_row_flit(iflit_t seen);
    expect_t               item;
    int                    vc;
    int                    index;
    int                    choice;
    int                    port;
    int                    age_delta;
    bit                    open;
    logic    [VcWidth-1:0] out_vc;
    vc    = int'(seen.in_vc);
    index = find_expect(vc, seen);
    if (index < 0)
      fail($sformatf(
           "cycle %0d: unexpected flit for column %0d: %s",
           cycle,
           int'(seen.out_port) % int'(T),
           describe(
               seen
           )
           ));
    item = expect_q[vc][index];
    expect_q[vc].delete(index);

    // A head that cut through, or whose tail had not reached the link stage
    // when it was granted, leaves only behind every older flit of its VC
    if (item.head) begin
      open = !packet_closed.exists(item.pkt) || packet_closed[item.pkt] >= cycle - 4;
      if (index > 0 && (open || cycle - item.taken == longint'(ClaimedLatency)))
        fail($sformatf(
             "cycle %0d: %s head of packet %0d passed packet %0d flit %0d of VC %0d",
             cycle,
             open ? "open" : "cut-through",
             item.pkt,
             expect_q[vc][0].pkt,
             expect_q[vc][0].index,
             vc
             ));
    end

    // Route, possibly from either copy around a swap
    if (packet_choice.exists(item.pkt)) choice = packet_choice[item.pkt];
    else if (item.alt && int'(seen.out_port) == item.alt_port && seen.flit.vc == item.alt_vc)
      choice = 1;
    else choice = 0;
    packet_choice[item.pkt] = choice;
    port = (choice != 0) ? item.alt_port : item.port;
    out_vc = (choice != 0) ? item.alt_vc : item.vc;

    // A diverted head sets the route of the rest of its packet
    if (item.eligible && (int'(seen.out_port) != port || seen.flit.vc !== out_vc ||
                          seen.flit.data !== item.data)) begin
      accept_divert(item, seen);
      divert_port[item.pkt] = int'(seen.out_port);
      divert_vc[item.pkt]   = seen.flit.vc;
      diverted++;
    end
    if (item.eligible) eligible_seen++;
    if (item.eligible && choice_watch) begin
      choice_q.push_back('{taken: item.taken, diverted: divert_port.exists(item.pkt)});
    end
    if (divert_port.exists(item.pkt)) begin
      port   = divert_port[item.pkt];
      out_vc = divert_vc[item.pkt];
      if (item.head) item.data = seen.flit.data;
    end
    if (item.head) begin
      if (!sel_count.exists(port)) sel_count[port] = 0;
      sel_count[port]--;
      packet_column[item.pkt] = int'(seen.out_port) % int'(T);
    end

    if (int'(seen.out_port) != port || seen.flit.vc !== out_vc || seen.flit.head !== item.head ||
        seen.flit.tail !== item.tail || (!item.poison_any && seen.flit.poison !== item.poison) ||
        (!item.data_any && seen.flit.data !== item.data) ||
        $isunknown(
            {seen.age, seen.out_port, seen.in_vc, seen.flit.vc, seen.flit.head, seen.flit.tail}
        )) begin
      $display("packet %0d flit %0d taken at cycle %0d", item.pkt, item.index, item.taken);
      $display("expected port %0d vc %0d in_vc %0d head %0b tail %0b poison %0b%s data %h", port,
               out_vc, vc, item.head, item.tail, item.poison, item.poison_any ? "(any)" : "",
               item.data);
      $display("seen     %s", describe(seen));
      fail($sformatf(
           "cycle %0d: row flit differs from the model (packet %0d flit %0d)",
           cycle,
           item.pkt,
           item.index
           ));
    end

    // Age stamp is the head arrival cycle plus a fixed offset
    age_delta = int'((longint'(seen.age) - item.taken) % longint'(AgeMod));
    if (age_delta < 0) age_delta += AgeMod;
    if (!age_known) begin
      age_known  = 1'b1;
      age_offset = age_delta;
    end else if (age_delta != age_offset) begin
      fail($sformatf(
           "cycle %0d: packet %0d flit %0d age %0d, expected %0d",
           cycle,
           item.pkt,
           item.index,
           seen.age,
           (item.taken + longint'(age_offset)) % longint'(AgeMod)
           ));
    end

    if (item.head) begin
      last_latency = int'(cycle - item.taken);
      if (last_latency > worst_latency) worst_latency = last_latency;
    end
    port_flits[port]++;
    flits_out++;

    // Every flit on the row bus was committed to the port it leaves for
    if (!commit_port.exists(item.pkt)) begin
      fail($sformatf(
           "cycle %0d: packet %0d flit %0d on the row bus without a commit",
           cycle,
           item.pkt,
           item.index
           ));
    end
    if (commit_port[item.pkt] != int'(seen.out_port)) begin
      fail($sformatf(
           "cycle %0d: packet %0d committed to port %0d, leaves for port %0d",
           cycle,
           item.pkt,
           commit_port[item.pkt],
           seen.out_port
           ));
    end
    row_to[int'(seen.out_port)]++;
    if (item.failing) fail_row[item.pkt] = cycle;
    seen_pkt     = item.pkt;
    seen_failing = item.failing;
  endfunction

  // Row credits of one flit. A head with the packet-credit mark holds room
  // for its whole packet, whose other flits follow it alone on their VC and
  // column and need no credit of their own. The room of a packet cut short
  // by a double-bit error is free again once its poisoned tail has left.
  function automatic void take_row_credit(iflit_t seen);
    int column;
    int vc;
    int length;
    int view[NumVcs];
    column = int'(seen.out_port) % int'(T);
    vc     = int'(seen.in_vc);
    for (int v = 0; v < NumVcs; v++) view[v] = row_occ[column][v] + reserved_left[column][v];
    if (reserved_left[column][vc] > 0) begin
      if (seen.flit.head || seen.pkt_credit || seen_pkt != reserved_pkt[column][vc])
        fail($sformatf(
             "cycle %0d: packet %0d between the flits of reserved packet %0d on VC %0d column %0d",
             cycle,
             seen_pkt,
             reserved_pkt[column][vc],
             vc,
             column
             ));
      reserved_left[column][vc]--;
      if (seen.flit.tail && reserved_left[column][vc] > 0) begin
        if (!seen_failing)
          fail($sformatf(
               "cycle %0d: reserved packet %0d ends %0d flits early",
               cycle,
               seen_pkt,
               reserved_left[column][vc]
               ));
        reserved_left[column][vc] = 0;
      end
      if (!seen.flit.tail && reserved_left[column][vc] == 0)
        fail($sformatf("cycle %0d: reserved packet %0d longer than its length", cycle, seen_pkt));
    end else if (seen.pkt_credit) begin
      if (!seen.flit.head) fail($sformatf("cycle %0d: packet-credit mark on a body flit", cycle));
      if (!packet_length.exists(seen_pkt) || cycle - packet_closed[seen_pkt] < 6)
        fail($sformatf("cycle %0d: packet %0d reserved before it was closed", cycle, seen_pkt));
      length = packet_length[seen_pkt];
      if (!packet_fits(view, int'(RowDepth), vc, length))
        fail($sformatf(
             "cycle %0d: packet %0d of %0d flits reserved on VC %0d column %0d without room",
             cycle,
             seen_pkt,
             length,
             vc,
             column
             ));
      reserved_left[column][vc] = seen.flit.tail ? 0 : length - 1;
      reserved_pkt[column][vc]  = seen_pkt;
      if (seen.flit.tail && length > 1 && !seen_failing)
        fail($sformatf("cycle %0d: reserved head of packet %0d ends alone", cycle, seen_pkt));
      reserved_heads++;
    end else if (!credit_ok(view, int'(RowDepth), vc)) begin
      fail($sformatf(
           "cycle %0d: row flit to column %0d on VC %0d without a row credit", cycle, column, vc));
    end
  endfunction

  function automatic void take_row_flit(iflit_t seen);
    int column;
    int delay;
    row_return_t ret;
    if (int'(seen.out_port) >= int'(P)) fail($sformatf("row flit to port %0d", seen.out_port));
    column = int'(seen.out_port) % int'(T);
    check_row_flit(seen);
    take_row_credit(seen);
    row_occ[column][seen.in_vc]++;
    column_flits[column]++;
    delay   = rand_range(row_delay_min, row_delay_max);
    ret.due = cycle + longint'(delay);
    ret.vc  = seen.in_vc;
    row_pending[column].push_back(ret);
  endfunction

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  function automatic void count_events();
    logic [EvCount-1:0] bits;
    bits = {
      event_bits.ecc_uncorrected,
      event_bits.ecc_corrected,
      event_bits.drop_level,
      event_bits.drop_route_miss,
      event_bits.drop_no_credit,
      event_bits.drop_overlong,
      event_bits.drop_headless,
      event_bits.drop_malformed
    };
    for (int kind = 0; kind < EvCount; kind++) if (bits[kind]) events_seen[kind]++;
    if (event_bits.ecc_corrected) begin
      if (ecc_bank_q.size() == 0)
        fail($sformatf("cycle %0d: ecc_corrected without an injected error", cycle));
      if (int'(event_bits.ecc_bank) != ecc_bank_q[0] || int'(event_bits.ecc_addr) != ecc_addr_q[0]) begin
        fail($sformatf(
             "cycle %0d: ecc_corrected at bank %0d address %0d, injected at bank %0d address %0d",
             cycle,
             event_bits.ecc_bank,
             event_bits.ecc_addr,
             ecc_bank_q[0],
             ecc_addr_q[0]
             ));
      end
      void'(ecc_bank_q.pop_front());
      void'(ecc_addr_q.pop_front());
    end
  endfunction

  function automatic void check_events();
    for (int kind = 0; kind < EvCount; kind++) begin
      if (events_seen[kind] != events_expected[kind]) begin
        fail($sformatf(
             "%s pulsed %0d times, expected %0d",
             event_name(
                 kind
             ),
             events_seen[kind],
             events_expected[kind]
             ));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Engine: samples the port at every edge and drives the next cycle
  // --------------------------------------------------------------------------
  function automatic void clear_state();
    for (int v = 0; v < NumVcs; v++) begin
      link_occ[v] = 0;
      vc_state[v] = '{default: 0};
      expect_q[v].delete();
      random_pending[v].delete();
      for (int c = 0; c < T; c++) begin
        row_occ[c][v]       = 0;
        reserved_left[c][v] = 0;
      end
    end
    packet_length.delete();
    reserved_heads = 0;
    for (int c = 0; c < T; c++) begin
      row_pending[c].delete();
      row_hold[c]     = 1'b0;
      row_hold_vc[c]  = '0;
      column_flits[c] = 0;
      for (int v = 0; v < NumVcs; v++) row_allow[c][v] = 0;
    end
    for (int kind = 0; kind < EvCount; kind++) begin
      events_expected[kind] = 0;
      events_seen[kind]     = 0;
    end
    script_q.delete();
    op_q.delete();
    ecc_bank_q.delete();
    ecc_addr_q.delete();
    packet_choice.delete();
    packet_columns.delete();
    packet_passed.delete();
    packet_column.delete();
    packet_closed.delete();
    divert_port.delete();
    divert_vc.delete();
    sel_count.delete();
    commit_due.delete();
    drop_due.delete();
    release_log.delete();
    commit_port.delete();
    route_port.delete();
    route_alt.delete();
    route_open.delete();
    fail_row.delete();
    commits_total  = 0;
    releases_total = 0;
    for (int p = 0; p < P; p++) begin
      commits_to[p]  = 0;
      releases_to[p] = 0;
      row_to[p]      = 0;
    end
    random_on  = 1'b0;
    paced_vc   = -1;
    awake_prev = bank_awake;
    for (int b = 0; b < NumBanks; b++) free_prev[b] = int'(BankDepth);
    op_state   = OpIdle;
    age_known  = 1'b0;
    present_ok = 1'b1;
    clear_table_model();
  endfunction

  // One credit per column and cycle, in order, past the VCs held alone. A
  // VC held alone still returns the credits that row_allow grants it.
  function automatic void drive_row_credits();
    int vc;
    int index;
    for (int c = 0; c < T; c++) begin
      row_crd[c] <= '0;
      if (row_hold[c]) continue;
      index = -1;
      for (int i = 0; i < row_pending[c].size() && index < 0; i++) begin
        vc = int'(row_pending[c][i].vc);
        if (!row_hold_vc[c][vc] || row_allow[c][vc] > 0) index = i;
      end
      if (index >= 0 && row_pending[c][index].due <= cycle) begin
        vc = int'(row_pending[c][index].vc);
        row_crd[c] <= '{valid: 1'b1, vc: row_pending[c][index].vc};
        if (row_hold_vc[c][vc]) row_allow[c][vc]--;
        row_pending[c].delete(index);
      end
    end
  endfunction

  function automatic void start_op();
    op_t op;
    op = op_q.pop_front();
    case (op.op)
      OpWrite: begin
        tbl_wr <= '{
            valid: 1'b1,
            tbl: op.kind,
            index: TableIdxWidth'(op.index),
            entry: op.entry
        };
        model_table[active_copy^1][op.kind][op.index] = op.entry;
        port_known[active_copy^1][op.kind][op.index]  = 1'b1;
      end
      OpSwap: begin
        swap_flip = cycle + 4;
        swap_old  = active_copy;
        copy_seen = 1'b0;
        op_state  = OpSwapping;
      end
      default: begin
        tbl_rd_req <= '{
            valid: 1'b1,
            active: op.active,
            tbl: op.kind,
            index: TableIdxWidth'(op.index)
        };
        read_expect     = model_table[active_copy^int'(!op.active)][op.kind][op.index];
        read_port_known = port_known[active_copy^int'(!op.active)][op.kind][op.index];
        op_start        = cycle;
        op_state        = OpReading;
      end
    endcase
  endfunction

  function automatic void drive_table_ops();
    tbl_wr     <= '0;
    tbl_swap   <= 1'b0;
    tbl_rd_req <= '0;
    case (op_state)
      OpReading: begin
        if (cycle - op_start > ReadLimit) fail("table read never answered");
      end
      OpSwapping: begin
        if (cycle == swap_flip - 1) tbl_swap <= 1'b1;
        if ((cycle == swap_flip + 1 || cycle == swap_flip + 2) && copy_busy) copy_seen = 1'b1;
        if (cycle > swap_flip + 2) begin
          if (!copy_seen) fail("copy_busy did not rise after a swap");
          if (!copy_busy) op_state = OpIdle;
        end
      end
      default: begin
        if (op_q.size() > 0 && ready_seen && !copy_busy && !sweep_busy) start_op();
      end
    endcase
  endfunction

  function automatic int link_total();
    int total;
    total = 0;
    for (int v = 0; v < NumVcs; v++) total += link_occ[v];
    return total;
  endfunction

  function automatic void present(flit_t flit, bit credit);
    in_valid <= 1'b1;
    in_flit  <= flit;
    present_ok = credit;
  endfunction

  function automatic void drive_ingress();
    int candidates[$];
    int vc;
    if (in_valid && !in_ready) return;
    in_valid <= 1'b0;
    if (script_q.size() > 0) begin
      if (script_q[0].gap > 0) begin
        script_q[0].gap--;
      end else if (script_q[0].forced || credit_ok(
              link_occ, int'(InDepth), int'(script_q[0].flit.vc)
          )) begin
        present(script_q[0].flit, credit_ok(link_occ, int'(InDepth), int'(script_q[0].flit.vc)));
        void'(script_q.pop_front());
      end
      return;
    end
    if (!random_on) return;
    if (random_paced) begin
      drive_paced();
      return;
    end
    if (!chance(random_rate)) return;
    if (random_cap > 0 && link_total() >= random_cap) return;
    for (int v = 0; v < NumVcs; v++) begin
      if (random_vc_mask[v] && (random_pending[v].size() > 0 || random_packets > 0) && credit_ok(
              link_occ, int'(InDepth), v
          )) begin
        candidates.push_back(v);
      end
    end
    if (candidates.size() == 0) return;
    vc = candidates[rand_below(candidates.size())];
    if (random_pending[vc].size() == 0) begin
      generate_packet(vc);
      random_packets--;
    end
    present(random_pending[vc].pop_front(), 1'b1);
  endfunction

  // Packets one at a time, each at line rate, started at random
  function automatic void drive_paced();
    int candidates[$];
    if (paced_vc < 0) begin
      if (random_packets <= 0 || rand_below(1000) >= random_start_pm) return;
      for (int v = 0; v < NumVcs; v++) begin
        if (random_vc_mask[v] && credit_ok(link_occ, int'(InDepth), v)) candidates.push_back(v);
      end
      if (candidates.size() == 0) return;
      paced_vc = candidates[rand_below(candidates.size())];
      if (random_pending[paced_vc].size() == 0) begin
        generate_packet(paced_vc);
        random_packets--;
      end
      pace = LineDen - LineNum;
    end
    if (pace < LineDen) pace += LineNum;
    if (pace < LineDen || !credit_ok(link_occ, int'(InDepth), paced_vc)) return;
    pace -= LineDen;
    present(random_pending[paced_vc].pop_front(), 1'b1);
    if (random_pending[paced_vc].size() == 0) paced_vc = -1;
  endfunction

  // Bank power: a bank is shut down only when it is empty and the awake
  // banks left behind keep more than the margin plus one packet
  function automatic void watch_banks();
    int remaining;
    for (int b = 0; b < NumBanks; b++) begin
      if (bank_awake[b] === 1'bx) fail("bank_awake_o unknown");
    end
    if (bank_awake == '0) fail($sformatf("cycle %0d: every bank shut down", cycle));
    for (int b = 0; b < NumBanks; b++) begin
      if (awake_prev[b] && !bank_awake[b]) begin
        remaining = 0;
        for (int o = 0; o < NumBanks; o++) if (o != b && awake_prev[o]) remaining += free_prev[o];
        if (free_prev[b] != int'(BankDepth))
          fail($sformatf(
               "cycle %0d: bank %0d shut down holding %0d flits",
               cycle,
               b,
               int'(BankDepth) - free_prev[b]
               ));
        if (remaining <= int'(pwr_cfg.bank_margin) + int'(MaxPacketFlits))
          fail($sformatf(
               "cycle %0d: bank %0d shut down with %0d free in the others, margin %0d",
               cycle,
               b,
               remaining,
               pwr_cfg.bank_margin
               ));
      end
    end
    awake_prev = bank_awake;
    for (int b = 0; b < NumBanks; b++) free_prev[b] = int'(dut.bank_free[b]);
    if (shut_counting) begin
      shut_window_cycles++;
      for (int b = 0; b < NumBanks; b++) if (!bank_awake[b]) shut_bank_cycles++;
    end
    if (link_total() > max_queue) max_queue = link_total();
  endfunction

  // Link-stage flits of one VC against the last grant of that VC. Condition
  // 4 of the cut-through rules forbids a cut-through in the cycle of a grant.
  function automatic void watch_cut();
    int offset;
    bit granted;
    if (dut.u_read.squash && dut.u_read.check_cut_q) cut_squashed++;
    if (offset_vc < 0) return;
    granted = dut.pop && !dut.pop_discard && int'(dut.pop_vc) == offset_vc;
    if (dut.u_link.link_valid_q && int'(dut.u_link.link_vc_q) == offset_vc) begin
      offset = granted ? 0 : int'(cycle - grant_cycle);
      if (offset > 3) offset = 3;
      offset_seen[offset]++;
      if (dut.cut) offset_cut[offset]++;
      if (granted && dut.cut) fail($sformatf("cycle %0d: cut-through beside a grant", cycle));
    end
    if (granted) grant_cycle = cycle;
  endfunction

  // Commits in ingress order, one cycle after each flit's link stage. A
  // head commits to its adaptive choice, which must be its minimal route
  // when it was not eligible to divert, and the rest of the packet to the
  // same port.
  function automatic void check_commit();
    commit_t item;
    int      port;
    if ($isunknown(commit_sel.valid)) fail("commit_o unknown");
    if (commit_due.size() > 0 && commit_due[0].due < cycle) begin
      fail($sformatf(
           "cycle %0d: no commit for packet %0d flit %0d taken in cycle %0d",
           cycle,
           commit_due[0].pkt,
           commit_due[0].index,
           commit_due[0].arrived
           ));
    end
    if (!commit_sel.valid) return;
    if (commit_due.size() == 0 || commit_due[0].due != cycle) begin
      fail($sformatf(
           "cycle %0d: commit to port %0d without a committed flit in the link stage",
           cycle,
           commit_sel.port
           ));
    end
    item = commit_due.pop_front();
    port = int'(commit_sel.port);
    if ($isunknown(commit_sel.port) || port >= int'(P))
      fail($sformatf("cycle %0d: commit to port %0d", cycle, commit_sel.port));
    if (item.index == 0) begin
      if (!route_open[item.pkt] && port != route_port[item.pkt] && port != route_alt[item.pkt]) begin
        fail($sformatf(
             "cycle %0d: head of packet %0d committed to port %0d, its route is port %0d",
             cycle,
             item.pkt,
             port,
             route_port[item.pkt]
             ));
      end
      commit_port[item.pkt] = port;
    end else if (!commit_port.exists(item.pkt) || commit_port[item.pkt] != port) begin
      fail($sformatf(
           "cycle %0d: packet %0d flit %0d committed to port %0d, its head elsewhere",
           cycle,
           item.pkt,
           item.index,
           port
           ));
    end
    commits_to[port]++;
    commits_total++;
  endfunction

  // A release names the port of a committed flit that the model expects to
  // be dropped. It comes no earlier than a squash in the decode stage of a
  // flit that cut through, and after the failing flit of its packet has
  // left on the row bus.
  function automatic void check_release();
    int port;
    int found;
    if ($isunknown(release_sel.valid)) fail("release_o unknown");
    if (!release_sel.valid) return;
    port  = int'(release_sel.port);
    found = -1;
    foreach (drop_due[i]) begin
      if (found < 0 && commit_port.exists(drop_due[i].pkt) && commit_port[drop_due[i].pkt] == port)
        found = i;
    end
    if (found < 0) begin
      fail($sformatf(
           "cycle %0d: release for port %0d with no committed flit to drop", cycle, release_sel.port
           ));
    end
    if (cycle < drop_due[found].arrived + 5) begin
      fail($sformatf(
           "cycle %0d: release of packet %0d flit %0d taken in cycle %0d, before its decode stage",
           cycle,
           drop_due[found].pkt,
           drop_due[found].index,
           drop_due[found].arrived
           ));
    end
    if (!fail_row.exists(drop_due[found].pkt) || cycle <= fail_row[drop_due[found].pkt]) begin
      fail($sformatf(
           "cycle %0d: release of packet %0d flit %0d before its failing flit left",
           cycle,
           drop_due[found].pkt,
           drop_due[found].index
           ));
    end
    release_log.push_back('{pkt: drop_due[found].pkt, index: drop_due[found].index,
                          arrived: drop_due[found].arrived, cycle: cycle});
    drop_due.delete(found);
    releases_to[port]++;
    releases_total++;
  endfunction

  // Once the port has drained, commits less releases per port equal the
  // flits that left toward it on the row bus.
  function automatic void check_commit_sums();
    if (commit_due.size() != 0) fail($sformatf("%0d commits never seen", commit_due.size()));
    if (drop_due.size() != 0) begin
      fail($sformatf(
           "%0d committed flits never released, first packet %0d flit %0d",
           drop_due.size(),
           drop_due[0].pkt,
           drop_due[0].index
           ));
    end
    for (int p = 0; p < P; p++) begin
      if (commits_to[p] - releases_to[p] != row_to[p]) begin
        fail($sformatf(
             "port %0d: %0d commits less %0d releases, %0d flits on the row bus",
             p,
             commits_to[p],
             releases_to[p],
             row_to[p]
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > cycle_limit) fail($sformatf("watchdog: cycle %0d", cycle));
    if (!rst_n) begin
      if (in_ready !== 1'b0) fail("in_ready high in reset");
      if (row_valid !== 1'b0) fail("row_valid high in reset");
      if (crd.valid !== 1'b0) fail("credit returned in reset");
      if (commit_sel.valid !== 1'b0 || release_sel.valid !== 1'b0)
        fail("commit or release in reset");
      in_reset = 1'b1;
      clear_state();
      in_valid   <= 1'b0;
      tbl_wr     <= '0;
      tbl_swap   <= 1'b0;
      tbl_rd_req <= '0;
      for (int c = 0; c < T; c++) row_crd[c] <= '0;
    end else begin
      if (in_reset) begin
        in_reset      = 1'b0;
        ready_seen    = 1'b0;
        sweep_seen    = 1'b0;
        release_cycle = cycle;
      end
      check_mirror_balance();

      // Sweep and ready
      if (in_ready === 1'bx) fail("in_ready unknown");
      if (!ready_seen) begin
        if (sweep_busy) sweep_seen = 1'b1;
        if (in_ready) begin
          ready_seen   = 1'b1;
          sweep_cycles = int'(cycle - release_cycle);
          if (!sweep_seen) fail("sweep_busy never high after reset");
          if (sweep_cycles < GroupEntries || longint'(sweep_cycles) > SweepLimit) begin
            fail($sformatf(
                 "in_ready rose %0d cycles after reset, sweep of %0d entries",
                 sweep_cycles,
                 GroupEntries
                 ));
          end
        end else if (cycle - release_cycle > SweepLimit) begin
          fail($sformatf("in_ready still low %0d cycles after reset", SweepLimit));
        end
      end else if (!in_ready) begin
        fail($sformatf("cycle %0d: in_ready fell", cycle));
      end
      if (in_ready && sweep_busy) fail("in_ready high during the sweep");

      // Swap flips now and fills the new shadow once the window has passed
      if (cycle == swap_flip) active_copy ^= 1;
      if (cycle == swap_flip + 1) begin
        for (int kind = 0; kind < 3; kind++) begin
          model_table[active_copy^1][kind] = model_table[active_copy][kind];
          port_known[active_copy^1][kind]  = port_known[active_copy][kind];
        end
      end

      // Ingress and credit return
      if (in_valid && in_ready) begin
        take_flit(in_flit, present_ok);
        link_occ[in_flit.vc]++;
      end
      if (crd.valid === 1'bx) fail("crd_o unknown");
      if (crd.valid) begin
        if (link_occ[crd.vc] <= 0)
          fail($sformatf("cycle %0d: credit on VC %0d with no flit outstanding", cycle, crd.vc));
        link_occ[crd.vc]--;
      end

      // Commits, releases and the row bus
      check_commit();
      check_release();
      if (row_valid === 1'bx) fail("row_valid unknown");
      if (row_valid) take_row_flit(row_flit);
      for (int c = 0; c < T; c++) if (row_crd[c].valid) row_occ[c][row_crd[c].vc]--;

      // Events and table reads
      count_events();
      if (tbl_rd_rsp.valid) begin
        if (op_state != OpReading) fail("table read response without a request");
        if (tbl_rd_rsp.entry.valid != read_expect.valid ||
            (read_port_known && tbl_rd_rsp.entry.port != read_expect.port)) begin
          fail($sformatf(
               "table read: valid %0b port %0d, expected valid %0b port %0d%s",
               tbl_rd_rsp.entry.valid,
               tbl_rd_rsp.entry.port,
               read_expect.valid,
               read_expect.port,
               read_port_known ? "" : " (any)"
               ));
        end
        op_state = OpIdle;
      end

      watch_banks();
      watch_cut();
      watch_queues();
      if (sel.valid === 1'bx) fail("sel_o unknown");
      if (sel.valid) begin
        if (!sel_count.exists(int'(sel.port))) sel_count[int'(sel.port)] = 0;
        sel_count[int'(sel.port)]++;
      end
      drive_row_credits();
      drive_table_ops();
      drive_ingress();
    end
  end

  // --------------------------------------------------------------------------
  // Sequencing helpers
  // --------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_ready();
    while (!ready_seen || in_reset) @(posedge clk);
  endtask

  task automatic apply_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (in_ready !== 1'b0) fail("in_ready not low at once in reset");
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_ops();
    @(posedge clk);
    while (op_q.size() > 0 || op_state != OpIdle || copy_busy) @(posedge clk);
  endtask

  task automatic wait_sent();
    @(posedge clk);
    while (script_q.size() > 0 || in_valid) @(posedge clk);
  endtask

  function automatic bit quiet();
    for (int v = 0; v < NumVcs; v++) begin
      if (expect_q[v].size() > 0 || link_occ[v] != 0 || random_pending[v].size() > 0) return 1'b0;
    end
    for (int c = 0; c < T; c++) begin
      if (row_pending[c].size() > 0) return 1'b0;
      for (int v = 0; v < NumVcs; v++) if (row_occ[c][v] != 0) return 1'b0;
    end
    return script_q.size() == 0 && !in_valid && (!random_on || random_packets == 0);
  endfunction

  task automatic drain();
    longint start;
    for (int c = 0; c < T; c++) begin
      row_hold[c]    = 1'b0;
      row_hold_vc[c] = '0;
    end
    start = cycle;
    while (!quiet()) begin
      @(posedge clk);
      if (cycle - start > DrainLimit) begin
        for (int v = 0; v < NumVcs; v++) begin
          $display("VC %0d: %0d flits expected, %0d link credits out", v, expect_q[v].size(),
                   link_occ[v]);
          if (expect_q[v].size() > 0) begin
            $display("  next: packet %0d flit %0d port %0d", expect_q[v][0].pkt,
                     expect_q[v][0].index, expect_q[v][0].port);
          end
        end
        fail("drain: flits or credits still outstanding");
      end
    end
    wait_cycles(40);
    if (!quiet()) fail("drain: traffic after the port was quiet");
    random_on = 1'b0;
  endtask

  task automatic queue_op(op_e op, table_e kind = TableGroup, int index = 0, entry_t entry = '0,
                          bit active = 1'b0);
    op_t item;
    item.op     = op;
    item.kind   = kind;
    item.index  = index;
    item.entry  = entry;
    item.active = active;
    op_q.push_back(item);
  endtask

  function automatic entry_t make_entry(bit valid, int port);
    entry_t entry;
    entry.valid    = valid;
    entry.reserved = 1'b0;
    entry.port     = PortWidth'(port);
    return entry;
  endfunction

  function automatic int random_usable_port();
    int port;
    do port = rand_below(int'(P)); while (!usable(port));
    return port;
  endfunction

  // Roles by tile row: local, global, endpoint, then mixed
  task automatic setup_config(bit unused_port);
    own_group  = rand_below(int'(G));
    own_router = rand_below(int'(R));
    for (int p = 0; p < P; p++) begin
      case (p / int'(T))
        0:       port_role[p] = RoleLocal;
        1:       port_role[p] = RoleGlobal;
        2:       port_role[p] = RoleEndpoint;
        default: port_role[p] = role_e'(rand_range(1, 3));
      endcase
    end
    port_role[Port] = RoleLocal;
    if (unused_port) port_role[UnusedPort] = RoleUnused;
    wait_cycles(4);
  endtask

  function automatic entry_t fixed_group_entry(int index);
    if (index < InvalidIndex) return make_entry(1'b1, ProbeIndex + index);
    if (index == InvalidIndex) return make_entry(1'b0, random_usable_port());
    if (index == GlobalIndex) return make_entry(1'b1, int'(T));
    return make_entry(1'b1, random_usable_port());
  endfunction

  function automatic entry_t fixed_router_entry(int index);
    if (R > 1 && P < 64 && index == (own_router + 1) % int'(R)) return make_entry(1'b1, int'(P));
    return make_entry(1'b1, random_usable_port());
  endfunction

  function automatic entry_t fixed_endpoint_entry(int index);
    if (index == 0) return make_entry(1'b1, UnusedPort);
    return make_entry(1'b1, random_usable_port());
  endfunction

  // Write every entry into the shadow, swap, and let the copy make both equal
  task automatic fill_tables();
    for (int i = 0; i < GroupEntries; i++) queue_op(OpWrite, TableGroup, i, fixed_group_entry(i));
    for (int i = 0; i < R; i++) queue_op(OpWrite, TableRouter, i, fixed_router_entry(i));
    for (int i = 0; i < E; i++) queue_op(OpWrite, TableEndpoint, i, fixed_endpoint_entry(i));
    queue_op(OpSwap);
    wait_ops();
  endtask

  task automatic start_random(int packets, int rate, int len_min, int len_max);
    random_packets     = packets;
    random_rate        = rate;
    random_len_min     = len_min;
    random_len_max     = len_max;
    random_cap         = 0;
    random_both        = 1'b0;
    random_vc_mask     = '1;
    random_column_mask = '1;
    random_paced       = 1'b0;
    paced_vc           = -1;
    random_on          = 1'b1;
  endtask

  task automatic wait_random_done();
    @(posedge clk);
    while (random_packets > 0) @(posedge clk);
  endtask

  // Exactly RowDepth flits leave for a column whose credits are held
  task automatic probe_row_credits();
    int start;
    for (int c = 0; c < T; c++) begin
      row_hold[c] = 1'b1;
      start       = column_flits[c];
      for (int v = 0; v < NumVcs; v++) queue_packet(v, probe_head(c, v), 3);
      wait_sent();
      wait_cycles(60);
      if (column_flits[c] - start != int'(RowDepth)) begin
        fail($sformatf(
             "%0d flits sent to column %0d against %0d held row credits",
             column_flits[c] - start,
             c,
             RowDepth
             ));
      end
      drain();
    end
  endtask

  task automatic finish_test();
    drain();
    check_events();
    check_commit_sums();
    probe_row_credits();
    drain();
    check_mirror_quiet("end");
    check_events();
    check_commit_sums();
    if (ecc_bank_q.size() > 0) fail("injected single-bit error never reported");
    if (flits_in > 0 && u_track.tracked_total == 0) fail("no tagged flit");
    if (u_track.tracked_q) fail("tagged flit not delivered after the drain");
    foreach (sel_count[port]) begin
      if (sel_count[port] != 0)
        fail($sformatf(
             "port %0d selected %0d times more than heads were sent to it", port, sel_count[port]));
    end
    for (int kind = 0; kind < EvCount; kind++) begin
      $display("%-16s %0d seen, %0d expected", event_name(kind), events_seen[kind],
               events_expected[kind]);
    end
    $display("flits in %0d, flits out %0d, sweep %0d cycles", flits_in, flits_out, sweep_cycles);
    $display("%0d flits tagged, %0d delivered", u_track.tracked_total, u_track.delivered_total);
    $display("%0d commits and %0d releases since the last reset", commits_total, releases_total);
    $display("%0d heads reserved their packets since the last reset", reserved_heads);
    $display("PASS %s", test_name);
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Bank hooks
  // --------------------------------------------------------------------------
  function automatic word_t bank_peek(int bank, int address);
    case (bank)
      0:       return dut.g_bank[0].u_ram.peek(address);
      1:       return dut.g_bank[1].u_ram.peek(address);
      2:       return dut.g_bank[2].u_ram.peek(address);
      default: return dut.g_bank[3].u_ram.peek(address);
    endcase
  endfunction

  function automatic void bank_poke(int bank, int address, word_t value);
    case (bank)
      0:       dut.g_bank[0].u_ram.poke(address, value);
      1:       dut.g_bank[1].u_ram.poke(address, value);
      2:       dut.g_bank[2].u_ram.poke(address, value);
      default: dut.g_bank[3].u_ram.poke(address, value);
    endcase
  endfunction

  // Locate a flit by its payload bits, which carry a unique serial number
  function automatic void find_word(data_t data, output int bank, output int address);
    int    found;
    word_t word;
    found = 0;
    bank    = 0;
    address = 0;
    for (int b = 0; b < NumBanks; b++) begin
      if (!bank_awake[b]) continue;
      for (int a = 0; a < BankDepth; a++) begin
        word = bank_peek(b, a);
        if (word[DataW-1:HdrWidth] == data[DataW-1:HdrWidth]) begin
          found++;
          bank    = b;
          address = a;
        end
      end
    end
    if (found != 1) fail($sformatf("flit %h found %0d times in the banks", data, found));
  endfunction

  function automatic void flip_bits(data_t data, int first, int second);
    int    bank;
    int    address;
    word_t word;
    find_word(data, bank, address);
    word = bank_peek(bank, address);
    word[first] = !word[first];
    if (second >= 0) word[second] = !word[second];
    bank_poke(bank, address, word);
    if (second < 0) begin
      ecc_bank_q.push_back(bank);
      ecc_addr_q.push_back(address);
      events_expected[EvCorrected]++;
    end else begin
      events_expected[EvUncorrected]++;
    end
    $display("cycle %0d: flipped bit %0d%s of bank %0d address %0d", cycle, first,
             second >= 0 ? $sformatf(" and %0d", second) : "", bank, address);
  endfunction

  // A double-bit error turns the flit into a poisoned tail and cuts the packet
  function automatic void expect_cut(int vc, data_t data);
    int index;
    int pkt;
    index = -1;
    foreach (expect_q[vc][i]) begin
      if (expect_q[vc][i].data[DataW-1:HdrWidth] == data[DataW-1:HdrWidth]) index = i;
    end
    if (index < 0) fail("testbench: corrupted flit not in the expectation");
    pkt                            = expect_q[vc][index].pkt;
    expect_q[vc][index].tail       = 1'b1;
    expect_q[vc][index].poison     = 1'b1;
    expect_q[vc][index].poison_any = 1'b0;
    if (expect_q[vc][index].head) begin
      expect_q[vc][index].data    = rebuild_head(expect_q[vc][index].data);
      expect_q[vc][index].rebuilt = 1'b1;
    end else expect_q[vc][index].data_any = 1'b1;
    expect_q[vc][index].failing = 1'b1;
    while (index + 1 < expect_q[vc].size() && expect_q[vc][index+1].pkt == pkt) begin
      commit_t dropped;
      dropped.due     = expect_q[vc][index+1].arrived + 4;
      dropped.pkt     = pkt;
      dropped.index   = expect_q[vc][index+1].index;
      dropped.arrived = expect_q[vc][index+1].arrived;
      drop_due.push_back(dropped);
      expect_q[vc].delete(index + 1);
    end
    if (vc_state[vc].open && vc_state[vc].pkt == pkt) vc_state[vc].discard = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_latency();
    int worst;
    int vc;
    worst = 0;
    for (int i = 0; i < 16; i++) begin
      vc                 = i % NumVcs;
      random_column_mask = '1;
      random_both        = 1'b0;
      queue_packet(vc, deliverable_head(vc), 1 + i % 3);
      drain();
      $display("MEASURE in_port_latency vc %0d: %0d cycles", vc, last_latency);
      if (last_latency > worst) worst = last_latency;
      if (last_latency > LatencyLimit)
        fail($sformatf("header latency %0d cycles, limit %0d", last_latency, LatencyLimit));
    end
    if (worst != ClaimedLatency)
      $display("note: worst header latency %0d cycles, pipeline budget %0d", worst, ClaimedLatency);
  endtask

  task automatic vary_backpressure(int rounds, int hold_pct);
    for (int round = 0; round < rounds && random_packets > 0; round++) begin
      for (int c = 0; c < T; c++) row_hold[c] = chance(hold_pct);
      row_delay_min = rand_range(1, 4);
      row_delay_max = row_delay_min + rand_range(0, 40);
      wait_cycles(rand_range(50, 300));
    end
    for (int c = 0; c < T; c++) row_hold[c] = 1'b0;
  endtask

  task automatic test_random();
    int rate;
    rate = (seed % 3 == 0) ? 100 : 60;
    start_random(1500, rate, 1, 9);
    vary_backpressure(1000, (seed % 3 == 2) ? 60 : 25);
    wait_random_done();
  endtask

  // Error cases, each followed by a good packet on the same VC
  task automatic good_packet(int vc);
    queue_packet(vc, probe_head(rand_below(int'(T)), vc), 2);
  endtask

  task automatic with_role(role_e role, int vc_bad, int vc_good);
    drain();
    port_role[Port] = role;
    wait_cycles(4);
    if (vc_bad >= 0) queue_packet(vc_bad, probe_head(0, vc_bad), 3);
    if (vc_good >= 0) queue_packet(vc_good, probe_head(1 % int'(T), vc_good), 2);
    drain();
  endtask

  task automatic test_errors();
    flit_t first[$];
    flit_t second[$];
    int    router;

    row_delay_min = 1;
    row_delay_max = 6;

    // Malformed headers
    if (G < (1 << GroupWidth)) begin
      queue_packet(0, head_data(
                   rand_range(int'(G), (1 << GroupWidth) - 1), 0, 0, 1'b0, 1'b0, 1'b0, 0), 3);
      good_packet(0);
    end
    if (R < (1 << RouterWidth)) begin
      queue_packet(
          1, head_data(
          other_group(), rand_range(int'(R), (1 << RouterWidth) - 1), 0, 1'b0, 1'b0, 1'b0, 0), 3);
      good_packet(1);
    end
    if (E < (1 << EndpointWidth)) begin
      queue_packet(
          2, head_data(
          other_group(), 0, rand_range(int'(E), (1 << EndpointWidth) - 1), 1'b0, 1'b0, 1'b0, 0), 3);
      good_packet(2);
    end
    begin
      data_t data;
      data = probe_head(0, 1);
      data[HdrClassBit] = 1'b1;
      queue_packet(1, data, 2);
      good_packet(1);
      data = probe_head(1 % int'(T), 6);
      data[HdrClassBit] = 1'b0;
      queue_packet(6, data, 4);
      good_packet(6);
    end
    drain();

    // Levels allowed by the role of the port
    with_role(RoleEndpoint, 1, 0);
    with_role(RoleEndpoint, 7, 4);
    with_role(RoleGlobal, 4, 6);
    with_role(RoleGlobal, 0, 1);
    with_role(RoleUnused, 0, -1);
    with_role(RoleUnused, 5, -1);
    with_role(RoleLocal, -1, 3);

    // Head on an open VC, whose flits extend the open packet
    build_packet(2, probe_head(0, 2), 3, first);
    build_packet(2, probe_head(1 % int'(T), 2), 3, second);
    queue_flit(first[0]);
    queue_flit(first[1]);
    foreach (second[i]) queue_flit(second[i]);
    good_packet(2);

    // Body and tail without a head
    build_packet(3, probe_head(0, 3), 3, first);
    queue_flit(first[1]);
    queue_flit(first[2]);
    good_packet(3);
    drain();

    // Longer than nine flits
    queue_packet(5, probe_head(0, 5), 12);
    good_packet(5);
    queue_packet(5, probe_head(1 % int'(T), 5), 10);
    queue_packet(5, probe_head(0, 5), 9);
    good_packet(5);
    drain();

    // Route misses from an invalid entry, a port outside the router and an unused port
    queue_packet(0, head_data((own_group + 1 + InvalidIndex) % int'(G), 0, 0, 1'b0, 1'b0, 1'b0, 0),
                 4);
    good_packet(0);
    if (R > 1 && P < 64) begin
      router = (own_router + 1) % int'(R);
      queue_packet(1, head_data(own_group, router, 0, 1'b0, 1'b0, 1'b0, 0), 3);
      good_packet(1);
    end
    queue_packet(5, head_data(own_group, own_router, 0, 1'b1, 1'b0, 1'b0, 0), 2);
    good_packet(5);
    drain();

    // Level error toward a global port, and the highest level that passes
    queue_packet(3, head_data((own_group + 1 + GlobalIndex) % int'(G), 0, 0, 1'b0, 1'b0, 1'b0, 0),
                 3);
    good_packet(3);
    queue_packet(2, head_data((own_group + 1 + GlobalIndex) % int'(G), 0, 0, 1'b0, 1'b0, 1'b0, 0),
                 3);
    queue_packet(7, head_data((own_group + 1 + GlobalIndex) % int'(G), 1, 1, 1'b1, 1'b1, 1'b0, 0),
                 1);
    good_packet(7);
    drain();

    // Intermediate group equal to the own group clears nonmin, another one routes
    queue_packet(0, head_data(own_group, own_router, 1, 1'b0, 1'b0, 1'b1, own_group), 2);
    queue_packet(0, head_data(
                 own_group, own_router, 1, 1'b0, 1'b0, 1'b1, (own_group + 1 + ProbeIndex) % int'(G)
                 ), 2);
    queue_packet(4, head_data(
                 (own_group + 1 + InvalidIndex) % int'(G),
                 0,
                 0,
                 1'b1,
                 1'b0,
                 1'b1,
                 (own_group + 1 + ProbeIndex + 1) % int'(G)
                 ), 3);
    drain();
  endtask

  // Fill the buffer on one VC toward a held column until the credit rule stops it
  task automatic fill_to_full(int column, int vc, bit leave_open, output flit_t open_flits[$]);
    int occupancy[NumVcs];
    int room;
    int length;
    row_hold[column] = 1'b1;
    queue_packet(vc, probe_head(column, vc), MaxPacketFlits);
    wait_sent();
    wait_cycles(60);
    occupancy = link_occ;
    room      = 0;
    while (credit_ok(
        occupancy, int'(InDepth), vc
    )) begin
      occupancy[vc]++;
      room++;
    end
    if (leave_open) room -= 2;
    while (room > 0) begin
      length = (room > int'(MaxPacketFlits)) ? int'(MaxPacketFlits) : room;
      queue_packet(vc, probe_head(column, vc), length);
      room -= length;
    end
    if (leave_open) begin
      build_packet(vc, probe_head(column, vc), 6, open_flits);
      queue_flit(open_flits[0]);
      queue_flit(open_flits[1]);
    end
    wait_sent();
    wait_cycles(30);
    if (credit_ok(link_occ, int'(InDepth), vc)) fail("testbench: buffer not full after filling");
  endtask

  task automatic test_nocredit();
    flit_t packet[$];
    flit_t unused[$];
    int    column;
    int    vc;
    int    other;

    column        = rand_below(int'(T));
    vc            = rand_below(NumVcs);
    other         = (vc + 1) % NumVcs;
    row_delay_min = 1;
    row_delay_max = 8;

    // Head without a credit, while an empty VC keeps its own entry
    fill_to_full(column, vc, 1'b0, unused);
    queue_packet(other, probe_head(column, other), 1);
    build_packet(vc, probe_head(column, vc), 3, packet);
    queue_flit(packet[0], 1'b1);
    wait_sent();
    wait_cycles(20);
    drain();
    queue_flit(packet[1]);
    queue_flit(packet[2]);
    good_packet(vc);
    drain();

    // Body without a credit, delivered one flit short with a poisoned tail
    fill_to_full(column, vc, 1'b1, packet);
    queue_flit(packet[2], 1'b1);
    wait_sent();
    wait_cycles(20);
    drain();
    queue_flit(packet[3]);
    queue_flit(packet[4]);
    queue_flit(packet[5]);
    good_packet(vc);
    drain();

    // Tail without a credit, packet open until a later tail
    fill_to_full(column, vc, 1'b1, packet);
    packet[2].tail = 1'b1;
    queue_flit(packet[2], 1'b1);
    wait_sent();
    wait_cycles(20);
    drain();
    queue_flit(make_flit(vc, 1'b0, 1'b1, random_data()));
    good_packet(vc);
    drain();
  endtask

  task automatic test_onebank();
    start_random(600, 100, 2, 9);
    random_cap    = (BankDepth > 32) ? int'(BankDepth) - 16 : int'(BankDepth) - 2;
    row_delay_min = 1;
    row_delay_max = 3;
    wait_random_done();
  endtask

  // One bank awake after reset, the others woken by the power slice under
  // traffic, then the cap lifted
  task automatic test_bankwake();
    start_random(800, 100, 2, 9);
    random_cap    = (BankDepth > 32) ? int'(BankDepth) - 16 : int'(BankDepth) - 2;
    row_delay_min = 1;
    row_delay_max = 3;
    wait_cycles(340);
    random_cap = 0;
    wait_random_done();
  endtask

  task automatic wait_one_bank(int limit);
    longint start;
    start = cycle;
    while ($countones(
        bank_awake
    ) != 1) begin
      @(posedge clk);
      if (cycle - start > longint'(limit))
        fail($sformatf("banks %b still awake %0d cycles after traffic stopped", bank_awake, limit));
    end
  endtask

  // Review case R1: one bank backed up, a second woken, a pause, then a burst
  task automatic test_bank_margin();
    longint start;
    int     first;
    int     second;
    if (!Cfg.en_sleep) fail("bank power is not built");
    wait_one_bank(200);
    first = 0;
    for (int b = 0; b < NumBanks; b++) if (bank_awake[b]) first = b;
    for (int c = 0; c < T; c++) row_hold[c] = 1'b1;

    // One VC toward one held column. Its row credits are used up at a slow
    // rate first, so that no read is left waiting and only the free space in
    // the first bank can wake the second.
    start_random(1000, 20, MaxPacketFlits, MaxPacketFlits);
    random_vc_mask     = NumVcs'(1);
    random_column_mask = T'(1);
    start              = cycle;
    while (credit_ok(
        row_occ[0], int'(RowDepth), 0
    )) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("row credits of the held column never used up");
    end
    random_paced    = 1'b1;
    random_start_pm = 1000;
    start           = cycle;
    while ($countones(
        bank_awake
    ) == 1) begin
      @(posedge clk);
      if (cycle - start > 2000) fail("second bank never woken with the first backed up");
    end
    random_on = 1'b0;
    second    = 0;
    for (int b = 0; b < NumBanks; b++) if (bank_awake[b] && b != first) second = b;
    wait_cycles(4);
    $display("cycle %0d: bank %0d woken with %0d flits stored, %0d free in bank %0d", cycle,
             second, link_total(), dut.bank_free[first], first);
    if (int'(dut.bank_free[second]) != int'(BankDepth))
      fail("second bank written before the pause");
    if (int'(dut.bank_free[first]) >= int'(pwr_cfg.bank_margin))
      fail("second bank woken before the first bank fell below the margin");

    // The empty second bank must stay awake through the pause
    start = cycle;
    while (cycle - start < 400) begin
      @(posedge clk);
      if (!bank_awake[second])
        fail($sformatf("cycle %0d: empty bank shut down during the pause", cycle));
    end

    // Burst at line rate on every VC against every credit, rows released later
    random_vc_mask     = '1;
    random_column_mask = '1;
    random_on          = 1'b1;
    wait_cycles(300);
    $display("cycle %0d: %0d flits stored, banks %b", cycle, link_total(), bank_awake);
    for (int c = 0; c < T; c++) row_hold[c] = 1'b0;
    random_packets = 40;
    wait_random_done();
    drain();
    if (events_seen[EvNoCredit] != 0) fail("credited flit dropped");
  endtask

  // Review case R5: line rate after a quiet period with one bank awake. The
  // zero-load figure is that of one packet sent at line rate to the idle port.
  task automatic test_bank_return();
    int zero_load;
    if (!Cfg.en_sleep) fail("bank power is not built");
    row_delay_min = 1;
    row_delay_max = 2;
    wait_one_bank(200);
    start_random(1, 100, MaxPacketFlits, MaxPacketFlits);
    random_paced    = 1'b1;
    random_start_pm = 1000;
    wait_random_done();
    drain();
    zero_load = last_latency;
    wait_one_bank(200);
    wait_cycles(200);
    if ($countones(bank_awake) != 1) fail("more than one bank awake after the quiet period");
    worst_latency = 0;
    max_queue     = 0;
    start_random(80, 100, MaxPacketFlits, MaxPacketFlits);
    random_paced    = 1'b1;
    random_start_pm = 1000;
    wait_random_done();
    drain();
    $display("MEASURE bank_return: queue at most %0d flits, header latency at most %0d cycles, %s",
             max_queue, worst_latency, $sformatf("zero-load figure %0d", zero_load));
    if (max_queue >= int'(MaxPacketFlits))
      fail($sformatf("queue reached %0d flits, one packet is %0d", max_queue, MaxPacketFlits));
    if (worst_latency > zero_load)
      fail($sformatf("header latency %0d cycles, zero-load figure %0d", worst_latency, zero_load));
  endtask

  // Bank-cycles in shutdown at 10 % of line rate, packets sent at line rate
  task automatic test_bank_power();
    int  offered;
    real load;
    real shut;
    if (!Cfg.en_sleep) fail("bank power is not built");
    row_delay_min = 1;
    row_delay_max = 4;
    // A packet of five flits on average lasts 8.5 cycles at line rate, so a
    // start chance of 13 per mille gives about a tenth of line rate.
    start_random(100000, 100, 1, MaxPacketFlits);
    random_paced    = 1'b1;
    random_start_pm = 13;
    wait_cycles(3000);
    offered            = flits_in;
    shut_bank_cycles   = 0;
    shut_window_cycles = 0;
    shut_counting      = 1'b1;
    wait_cycles(40000);
    shut_counting  = 1'b0;
    offered        = flits_in - offered;
    random_packets = 0;
    drain();
    load = real'(offered) * real'(LineDen) / (real'(LineNum) * real'(shut_window_cycles));
    shut = real'(shut_bank_cycles) / (real'(NumBanks) * real'(shut_window_cycles));
    $display("MEASURE bank_power: load %.3f of line rate, %.1f%% of bank-cycles in shutdown", load,
             100.0 * shut);
    if (load < 0.09 || load > 0.11)
      fail($sformatf("offered load %.3f, not 10%% of line rate", load));
    if (shut < ShutdownTarget)
      fail($sformatf(
           "%.1f%% of bank-cycles in shutdown, target %.0f%%", 100.0 * shut, 100.0 * ShutdownTarget
           ));
  endtask

  // Read rate of a backed-up port while writes go on at line rate
  task automatic read_rate_case(string name, logic [NumVcs-1:0] vcs, int delay, real target);
    longint start;
    int     out_start;
    int     left;
    real    rate;
    for (int c = 0; c < T; c++) row_hold[c] = 1'b1;
    start_random(100000, 100, MaxPacketFlits, MaxPacketFlits);
    random_paced    = 1'b1;
    random_start_pm = 1000;
    random_vc_mask  = vcs;
    start           = cycle;
    while (link_total() < 200) begin
      @(posedge clk);
      if (cycle - start > 4000) fail($sformatf("%s: backlog never built", name));
    end
    row_delay_min = delay;
    row_delay_max = delay;
    for (int c = 0; c < T; c++) row_hold[c] = 1'b0;
    wait_cycles(40);
    out_start = flits_out;
    wait_cycles(300);
    rate = real'(flits_out - out_start) / 300.0;
    left = link_total();
    random_packets = 0;
    drain();
    $display("MEASURE read_rate %s: %.3f flits per cycle, target %.2f", name, rate, target);
    if (left < 40) fail($sformatf("%s: backlog ran out during the window", name));
    if (rate < target) fail($sformatf("%s: read rate %.3f, target %.2f", name, rate, target));
  endtask

  // One pop per cycle is the ceiling. A single VC with a row credit loop of
  // about ten cycles is held to the 0.9 flit per cycle of its nine credits.
  task automatic test_read_rate();
    read_rate_case("one VC, short row loop", NumVcs'(1), 1, 0.95);
    read_rate_case("one VC, row loop of ten", NumVcs'(1), 7, 0.90);
    read_rate_case("two VCs, row loop of ten", NumVcs'(8'b0001_0001), 7, 0.95);
    read_rate_case("every VC, short row loop", '1, 1, 0.95);
    read_rate_case("every VC, row loop of ten", '1, 7, 0.95);
  endtask

  // Every port but the global ones looks congested, so eligible packets are
  // diverted onto global ports, then the congestion clears.
  task automatic test_divert();
    int    previous;
    int    vc;
    data_t head;
    flit_t packet[$];
    if (!Cfg.en_nonminimal) fail("non-minimal routing is not built");
    row_delay_min = 1;
    row_delay_max = 6;
    for (int p = 0; p < P; p++) status_backlog[p] = (port_role[p] == RoleGlobal) ? 0 : 15;
    wait_cycles(8);
    diverted      = 0;
    eligible_seen = 0;
    start_random(800, 60, 1, MaxPacketFlits);
    random_vc_mask = NumVcs'(8'b0001_0001);
    wait_random_done();
    random_vc_mask = '1;
    start_random(400, 60, 1, MaxPacketFlits);
    wait_random_done();
    drain();
    $display("MEASURE divert: %0d of %0d eligible packets diverted", diverted, eligible_seen);
    if (diverted * 2 < eligible_seen)
      fail($sformatf("%0d of %0d eligible packets diverted", diverted, eligible_seen));

    // Double-bit error in a diverted header: the rebuilt header keeps the
    // rewritten nonmin bit and inter_group. The row credits of its VC are
    // used up first by minimal packets, so that the packet waits in the buffer.
    for (int p = 0; p < P; p++) status_backlog[p] = 0;
    for (int c = 0; c < T; c++) row_hold[c] = 1'b1;
    vc = 4 * rand_below(2);
    for (int c = 0; c < T; c++) queue_packet(vc, probe_head(c, vc), MaxPacketFlits);
    wait_sent();
    wait_cycles(30);
    for (int p = 0; p < P; p++) status_backlog[p] = (port_role[p] == RoleGlobal) ? 0 : 15;
    wait_cycles(8);
    do
      head = deliverable_head(vc);
    while (!divert_eligible(
        head, VcWidth'(vc)
    ) || port_role[route_of(
        head, VcWidth'(vc), active_copy
    ).port] == RoleGlobal);
    previous = diverted;
    build_packet(vc, head, 4, packet);
    foreach (packet[i]) queue_flit(packet[i]);
    wait_sent();
    wait_cycles(30);
    flip_bits(packet[0].data, HdrWidth + 3, HdrWidth + 6);
    expect_cut(vc, packet[0].data);
    drain();
    if (diverted != previous + 1) fail("header with a double-bit error was not diverted");

    // With the congestion gone every packet takes its minimal route again
    for (int p = 0; p < P; p++) status_backlog[p] = 0;
    wait_cycles(8);
    previous = diverted;
    start_random(300, 60, 1, MaxPacketFlits);
    wait_random_done();
    drain();
    if (diverted != previous)
      fail($sformatf("%0d packets diverted without congestion", diverted - previous));
  endtask

  // Choice timing: a train of eligible one-flit packets toward one local
  // minimal port while a status word changes in cycle s. A head taken at
  // ingress in cycle i is looked up in i + 1, which offers candidate 2 on
  // the awake bits of the status words of i - 1, and makes its choice in
  // i + 3 on the costs of the status words of i + 1. Every group-table row
  // but those of the probe heads is invalid, so candidate 1 is a local port
  // at most, and all local ports but the minimal one show backlog 15.
  task automatic choice_train(string label, int column, int vc, int kind);
    longint flip_cycle;
    int     taken_before;
    int     first;
    int     diverted_in_train;
    bit     expected;
    choice_q.delete();
    choice_watch = 1'b1;
    for (int n = 0; n < 12; n++) begin
      int    group;
      data_t head;
      group = (own_group + 1 + ProbeIndex + column) % int'(G);
      head  = head_data(group, rand_below(int'(R)), rand_below(int'(E)), vc[2], 1'b0, 1'b0, 0);
      queue_packet(vc, head, 1);
    end

    // The change falls on a negedge a few heads into the train.
    taken_before = next_packet;
    first = 3 + rand_below(4);
    while (next_packet < taken_before + first) @(posedge clk);
    repeat (rand_below(3)) @(posedge clk);
    @(negedge clk);
    flip_cycle = cycle + 1;
    case (kind)
      0: status_backlog[column] = 15;
      1: status_backlog[column] = 0;
      2: for (int p = 0; p < P; p++) if (port_role[p] == RoleGlobal) status_asleep[p] = 1'b0;
      default: for (int p = 0; p < P; p++) if (port_role[p] == RoleGlobal) status_asleep[p] = 1'b1;
    endcase
    wait_sent();
    drain();
    choice_watch = 1'b0;
    if (choice_q.size() != 12) begin
      fail($sformatf("%s: %0d eligible heads seen", label, choice_q.size()));
    end

    // The status word of cycle i + 1 and the awake bits of cycle i - 1
    diverted_in_train = 0;
    foreach (choice_q[n]) begin
      longint taken;
      taken = choice_q[n].taken;
      case (kind)
        0: expected = taken + 1 >= flip_cycle;
        1: expected = taken + 1 < flip_cycle;
        2: expected = taken - 1 >= flip_cycle;
        default: expected = taken + 1 < flip_cycle;
      endcase
      if (choice_q[n].diverted != expected) begin
        fail($sformatf(
             "%s: head taken in cycle %0d, status changed in cycle %0d: diverted %b, expected %b",
             label,
             taken,
             flip_cycle,
             choice_q[n].diverted,
             expected
             ));
      end
      diverted_in_train += int'(choice_q[n].diverted);
    end
    if (diverted_in_train == 0 || diverted_in_train == choice_q.size()) begin
      fail($sformatf("%s: the change fell outside the train", label));
    end
    lag_diverted += diverted_in_train;
    lag_heads += choice_q.size();
  endtask

  // The limit rule inside the port: every port but the global ones shows
  // its full bit at zero backlog, so eligible packets with such a minimal
  // port divert and commit to their candidates. With every port full none
  // diverts.
  task automatic test_limit_divert();
    int previous;
    if (!Cfg.en_nonminimal) fail("non-minimal routing is not built");
    row_delay_min = 1;
    row_delay_max = 6;
    for (int p = 0; p < P; p++) status_full[p] = port_role[p] != RoleGlobal;
    wait_cycles(8);
    diverted      = 0;
    eligible_seen = 0;
    start_random(600, 60, 1, MaxPacketFlits);
    random_vc_mask = NumVcs'(8'b0001_0001);
    wait_random_done();
    drain();
    random_vc_mask = '1;
    $display("limit_divert: %0d of %0d eligible packets diverted", diverted, eligible_seen);
    if (diverted * 2 < eligible_seen)
      fail($sformatf("%0d of %0d eligible packets diverted", diverted, eligible_seen));

    for (int p = 0; p < P; p++) status_full[p] = 1'b1;
    wait_cycles(8);
    previous = diverted;
    start_random(300, 60, 1, MaxPacketFlits);
    random_vc_mask = NumVcs'(8'b0001_0001);
    wait_random_done();
    drain();
    random_vc_mask = '1;
    if (diverted != previous)
      fail($sformatf("%0d packets diverted with every port at its limit", diverted - previous));
    for (int p = 0; p < P; p++) status_full[p] = 1'b0;
  endtask

  task automatic test_status_lag();
    if (!Cfg.en_nonminimal) fail("non-minimal routing is not built");
    for (int i = int'(T); i < GroupEntries; i++) begin
      queue_op(OpWrite, TableGroup, i, make_entry(1'b0, random_usable_port()));
    end
    queue_op(OpSwap);
    wait_ops();
    for (int round = 0; round < 8; round++) begin
      int column;
      int vc;
      column = rand_below(int'(T));
      vc     = 4 * rand_below(2);
      for (int p = 0; p < P; p++) begin
        status_backlog[p] = (port_role[p] == RoleLocal && p != column) ? 15 : 0;
        status_asleep[p]  = 1'b0;
      end
      wait_cycles(8);

      // The minimal port's cost, m 0 against m 15
      choice_train("minimal port congested", column, vc, 0);
      choice_train("minimal port idle again", column, vc, 1);

      // Candidate 2 wakes and sleeps under m 6, which diverts onto an awake
      // global port (divert limit 1) but not onto a sleeping one (7)
      status_backlog[column] = 6;
      for (int p = 0; p < P; p++) if (port_role[p] == RoleGlobal) status_asleep[p] = 1'b1;
      wait_cycles(8);
      choice_train("global ports wake", column, vc, 2);
      choice_train("global ports sleep", column, vc, 3);
    end
    $display("status_lag: %0d of %0d heads diverted", lag_diverted, lag_heads);
  endtask

  task automatic test_edge();
    int shared;
    for (int c = 0; c < T; c++) row_hold[c] = 1'b1;
    start_random(500, 100, 2, 9);
    row_delay_min = 10;
    row_delay_max = 60;
    do begin
      @(posedge clk);
      shared = 0;
      for (int v = 0; v < NumVcs; v++) if (link_occ[v] > 1) shared += link_occ[v] - 1;
    end while (shared < int'(InDepth) - int'(NumVcs) - 1);
    $display("cycle %0d: one shared entry left, %0d flits stored", cycle, link_total());
    for (int c = 0; c < T; c++) row_hold[c] = 1'b0;
    wait_random_done();
  endtask

  // Hold a packet behind a blocked column, corrupt one of its words, release
  task automatic ecc_case(string name, int length, int target, int first_bit, int second_bit,
                          bit follow, bit open_end, bit nonmin_head);
    flit_t packet[$];
    int    column;
    int    vc;
    data_t head;

    column           = rand_below(int'(T));
    vc               = rand_below(NumVcs);
    row_hold[column] = 1'b1;
    $display("cycle %0d: %s on VC %0d toward column %0d", cycle, name, vc, column);

    queue_packet(vc, probe_head(column, vc), MaxPacketFlits);
    queue_packet(vc, probe_head(column, vc), 1);
    head = probe_head(column, vc);
    if (nonmin_head) begin
      head[HdrNonminBit] = 1'b1;
      head[HdrInterLsb+:GroupWidth] = GroupWidth'(own_group);
    end
    build_packet(vc, head, length, packet);
    for (int i = 0; i < (open_end ? target + 1 : length); i++) queue_flit(packet[i]);
    if (follow && !open_end) queue_packet(vc, probe_head(column, vc), 3);
    wait_sent();
    wait_cycles(30);

    flip_bits(packet[target].data, first_bit, second_bit);
    if (second_bit >= 0) expect_cut(vc, packet[target].data);
    row_hold[column] = 1'b0;

    if (open_end) begin
      while (expect_q[vc].size() > 0) @(posedge clk);
      for (int i = target + 1; i < length; i++) queue_flit(packet[i]);
      queue_packet(vc, probe_head(column, vc), 3);
    end
    drain();
  endtask

  task automatic test_ecc();
    int payload;
    payload = HdrWidth + 3;
    ecc_case("single-bit error in a body flit", 4, 1, payload, -1, 1'b0, 1'b0, 1'b0);
    ecc_case("single-bit error in a header field", 4, 0, HdrRouterLsb, -1, 1'b0, 1'b0, 1'b0);
    ecc_case("single-bit error in the poison bit", 4, 3, DataW, -1, 1'b0, 1'b0, 1'b0);
    ecc_case("single-bit error in a check bit", 4, 2, WordW - 1, -1, 1'b0, 1'b0, 1'b0);
    ecc_case("double-bit error in a header", 4, 0, HdrRouterLsb, HdrGroupLsb + 1, 1'b1, 1'b0, 1'b0);
    ecc_case("double-bit error in a rewritten header", 3, 0, payload, HdrGroupLsb, 1'b1, 1'b0,
             1'b1);
    ecc_case("double-bit error in a one-flit packet", 1, 0, payload, payload + 2, 1'b1, 1'b0, 1'b0);
    ecc_case("double-bit error in a middle flit", 5, 2, payload, payload + 5, 1'b1, 1'b0, 1'b0);
    ecc_case("double-bit error in a last flit", 4, 3, payload, DataW - 1, 1'b1, 1'b0, 1'b0);
    ecc_case("double-bit error before the rest arrives", 6, 2, payload + 1, DataW, 1'b0, 1'b1,
             1'b0);
  endtask

  // One flow across a swap, then table traffic while packets flow
  task automatic test_swap();
    int     index;
    int     old_port;
    int     new_port;
    int     moved_before;
    entry_t entry;
    int     kind;

    do
      index = rand_below(int'(R));
    while (index == own_router || index == (own_router + 1) % int'(R));
    old_port = int'(model_table[active_copy][TableRouter][index].port);
    do
      new_port = rand_below(int'(P));
    while (new_port == old_port || port_role[new_port] != RoleLocal);
    queue_op(OpWrite, TableRouter, index, make_entry(1'b1, new_port));
    wait_ops();
    queue_op(OpRead, TableRouter, index, '0, 1'b0);
    queue_op(OpRead, TableRouter, index, '0, 1'b1);
    wait_ops();

    row_delay_min = 1;
    row_delay_max = 4;
    moved_before  = port_flits[new_port];
    for (int i = 0; i < 40; i++)
      queue_packet(0, head_data(own_group, index, 0, 1'b0, 1'b0, 1'b0, 0), 3);
    wait_cycles(50);
    queue_op(OpSwap);
    wait_sent();
    drain();
    if (port_flits[new_port] == moved_before || port_flits[old_port] == 0)
      fail("flow did not move to the new route");
    wait_ops();
    queue_op(OpRead, TableRouter, index, '0, 1'b1);
    queue_op(OpRead, TableRouter, index, '0, 1'b0);
    wait_ops();

    // Writes, swaps and reads of both copies during traffic
    start_random(1200, 60, 1, 9);
    random_both = 1'b1;
    while (random_packets > 0) begin
      kind = rand_below(100);
      if (kind < 50) begin
        case (rand_below(
            3
        ))
          0: begin
            if (FreeIndex < GroupEntries) begin
              queue_op(OpWrite, TableGroup, rand_range(FreeIndex, GroupEntries - 1), make_entry(
                       chance(90), random_usable_port()));
            end
          end
          1: begin
            index = rand_below(int'(R));
            if (!(R > 1 && P < 64 && index == (own_router + 1) % int'(R))) begin
              queue_op(OpWrite, TableRouter, index, make_entry(chance(90), random_usable_port()));
            end
          end
          default: begin
            index = rand_range(1, int'(E) - 1);
            queue_op(OpWrite, TableEndpoint, index, make_entry(chance(90), random_usable_port()));
          end
        endcase
      end else if (kind < 60) begin
        queue_op(OpSwap);
      end else begin
        entry = '0;
        case (rand_below(
            3
        ))
          0:       queue_op(OpRead, TableGroup, rand_below(GroupEntries), entry, chance(50));
          1:       queue_op(OpRead, TableRouter, rand_below(int'(R)), entry, chance(50));
          default: queue_op(OpRead, TableEndpoint, rand_below(int'(E)), entry, chance(50));
        endcase
      end
      wait_ops();
      wait_cycles(rand_range(1, 30));
    end
    drain();

    // Every router and endpoint entry of both copies, and a sample of groups
    for (int active = 0; active < 2; active++) begin
      for (int i = 0; i < R; i++) queue_op(OpRead, TableRouter, i, '0, active[0]);
      for (int i = 0; i < E; i++) queue_op(OpRead, TableEndpoint, i, '0, active[0]);
      for (int i = 0; i < 32; i++)
      queue_op(OpRead, TableGroup, rand_below(GroupEntries), '0, active[0]);
    end
    wait_ops();
  endtask

  // Reset with a flit waiting, taken when in_ready rises, then every entry reads invalid
  task automatic test_sweep();
    start_random(100, 60, 1, 9);
    wait_random_done();
    drain();
    apply_reset(3);
    queue_packet(0, probe_head(0, 0), 1);
    wait_ready();
    for (int active = 0; active < 2; active++) begin
      for (int i = 0; i < GroupEntries; i++) queue_op(OpRead, TableGroup, i, '0, active[0]);
      for (int i = 0; i < R; i++) queue_op(OpRead, TableRouter, i, '0, active[0]);
      for (int i = 0; i < E; i++) queue_op(OpRead, TableEndpoint, i, '0, active[0]);
    end
    wait_ops();
    drain();
    if (events_seen[EvRouteMiss] != 1) fail("flit waiting through the sweep was not taken once");
    fill_tables();
    start_random(200, 60, 1, 9);
    wait_random_done();
  endtask

  task automatic test_reset();
    start_random(100000, 80, 1, 9);
    row_delay_min = 1;
    row_delay_max = 20;
    wait_cycles(rand_range(1500, 2500));
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    #1;
    if (in_ready !== 1'b0) fail("in_ready not low at once in reset");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_ready();
    fill_tables();
    start_random(800, 80, 1, 9);
    wait_random_done();
  endtask

  // A bank margin of 255 keeps three banks awake
  task automatic keep_banks_awake(bit keep);
    pwr_cfg.bank_margin = keep ? MarginWidth'(255) : PwrCfgReset.bank_margin;
    wait_cycles(60);
  endtask

  // A queue that empties and refills around the cut-through. The row credits
  // of one VC toward one column are used up, a packet is queued behind them,
  // the credits are released, and the next packet arrives after a gap that
  // moves its flits across the cycle in which the queue empties.
  task automatic test_cut_refill();
    flit_t packet[$];
    int    column;
    int    vc;
    row_delay_min = 1;
    row_delay_max = 3;
    for (int round = 0; round < 64; round++) begin
      // A flit can follow the last grant of its queue by one cycle only when
      // its write goes to another bank, so half the rounds keep three awake.
      if (round % 32 == 0) keep_banks_awake(round >= 32);
      column           = rand_below(int'(T));
      vc               = rand_below(NumVcs);
      offset_vc        = vc;
      grant_cycle      = -1000;
      row_hold[column] = 1'b1;
      queue_packet(vc, probe_head(column, vc), MaxPacketFlits);
      queue_packet(vc, probe_head(column, vc), 1 + (round / 8) % 4);
      wait_sent();
      wait_cycles(rand_range(2, 8));
      row_hold[column] = 1'b0;
      build_packet(vc, probe_head(chance(50) ? column : rand_below(int'(T)), vc), rand_range(
                   1, MaxPacketFlits), packet);
      foreach (packet[i]) queue_flit(packet[i], 1'b0, (i == 0) ? round % 8 : rand_range(0, 2));
      if (chance(30)) begin
        wait_cycles(rand_range(2, 12));
        row_hold[column] = 1'b1;
        wait_cycles(rand_range(4, 30));
        row_hold[column] = 1'b0;
      end
      drain();
    end
    offset_vc = -1;
    for (int offset = 0; offset < 4; offset++) begin
      $display("offset %0d%s: %0d link-stage flits, %0d cut through", offset,
               offset == 3 ? " or more" : "", offset_seen[offset], offset_cut[offset]);
    end
    if (offset_seen[0] == 0)
      fail("no flit reached the link stage in the cycle of its queue's grant");
    if (offset_cut[1] == 0 || offset_cut[2] == 0)
      fail("no flit cut through one or two cycles after its queue emptied");
  endtask

  // A head and a body back to back, toward a column other than the previous
  // packet's. The body must check the credit of its own packet's column.
  task automatic test_new_column();
    flit_t  packet     [$];
    int     old_column;
    int     new_column;
    int     vc;
    longint head_at;
    longint body_at;
    row_delay_min = 1;
    row_delay_max = 3;
    for (int round = 0; round < 16; round++) begin
      vc                   = rand_below(NumVcs);
      old_column           = rand_below(int'(T));
      new_column           = (old_column + 1 + rand_below(int'(T) - 1)) % int'(T);

      // One credit left toward the new column: the head takes it, the body waits
      row_hold[new_column] = 1'b1;
      queue_packet(vc, probe_head(new_column, vc), MaxPacketFlits - 1);
      queue_packet(vc, probe_head(old_column, vc), 2);
      build_packet(vc, probe_head(new_column, vc), 3, packet);
      foreach (packet[i]) queue_flit(packet[i]);
      wait_sent();
      wait_cycles(20);
      if (expect_q[vc].size() != 2)
        fail($sformatf(
             "%0d flits outstanding on VC %0d with the new column out of credits, expected 2",
             expect_q[vc].size(),
             vc
             ));
      drain();

      // The old column out of credits: head and body cut through back to back
      row_hold[old_column] = 1'b1;
      queue_packet(vc, probe_head(old_column, vc), MaxPacketFlits);
      wait_sent();
      wait_cycles(20);
      build_packet(vc, probe_head(new_column, vc), 2, packet);
      foreach (packet[i]) queue_flit(packet[i]);
      head_at = -1;
      body_at = -1;
      for (int wait_count = 0; wait_count < 40 && body_at < 0; wait_count++) begin
        @(posedge clk);
        if (row_valid && int'(row_flit.in_vc) == vc) begin
          if (row_flit.flit.data[DataW-1-:SerialW] == packet[0].data[DataW-1-:SerialW])
            head_at = cycle;
          if (row_flit.flit.data[DataW-1-:SerialW] == packet[1].data[DataW-1-:SerialW])
            body_at = cycle;
        end
      end
      if (head_at < 0 || body_at - head_at != 1)
        fail($sformatf(
             "head and body to a new column left at cycles %0d and %0d, expected back to back",
             head_at,
             body_at
             ));
      drain();
    end
  endtask

  // A queued head waits for its row credit toward one column. A one-flit
  // packet of another VC, which still has its reserved row entry, must not cut
  // through toward that column (condition 6) and is read from the buffer
  // instead, while toward any other column it cuts through.
  task automatic test_cut_held();
    int column;
    int other_column;
    int waiting_vc;
    int vc;
    row_delay_min = 1;
    row_delay_max = 3;
    for (int round = 0; round < 16; round++) begin
      column           = rand_below(int'(T));
      other_column     = (column + 1 + rand_below(int'(T) - 1)) % int'(T);
      waiting_vc       = rand_below(NumVcs);
      vc               = (waiting_vc + 1 + rand_below(NumVcs - 1)) % NumVcs;
      row_hold[column] = 1'b1;
      queue_packet(waiting_vc, probe_head(column, waiting_vc), MaxPacketFlits);
      queue_packet(waiting_vc, probe_head(column, waiting_vc), 2);
      wait_sent();
      wait_cycles(20);

      queue_packet(vc, probe_head(column, vc), 1);
      wait_sent();
      wait_cycles(20);
      if (last_latency <= int'(ClaimedLatency))
        fail($sformatf(
             "head toward a column with a waiting head left after %0d cycles, as a cut-through",
             last_latency
             ));

      queue_packet(vc, probe_head(other_column, vc), 1);
      wait_sent();
      wait_cycles(20);
      if (last_latency != int'(ClaimedLatency))
        fail($sformatf(
             "head toward a free column left after %0d cycles, cut-through takes %0d",
             last_latency,
             ClaimedLatency
             ));
      drain();
    end
  endtask

  // A double-bit error on the last buffered flit of a packet, with the next
  // flit of the packet arriving at every offset around the failing read
  task automatic test_dbe_cut();
    flit_t packet[$];
    int    column;
    int    vc;
    int    payload;
    int    gap;
    payload = HdrWidth + 3;
    row_delay_min = 1;
    row_delay_max = 2;
    for (int round = 0; round < 32; round++) begin
      gap = round % 16;
      if (gap == 0) keep_banks_awake(round >= 16);
      column           = rand_below(int'(T));
      vc               = rand_below(NumVcs);
      row_hold[column] = 1'b1;
      queue_packet(vc, probe_head(column, vc), MaxPacketFlits);
      build_packet(vc, probe_head(column, vc), 6, packet);
      for (int i = 0; i < 3; i++) queue_flit(packet[i]);
      wait_sent();
      wait_cycles(30);
      offset_vc = vc;
      flip_bits(packet[2].data, payload, payload + 4);
      expect_cut(vc, packet[2].data);
      row_hold[column] = 1'b0;
      // The rest keeps away from the failing read, which any write blocks while
      // one bank is awake
      queue_flit(packet[3], 1'b0, gap);
      queue_flit(packet[4], 1'b0, 12);
      queue_flit(packet[5]);
      queue_packet(vc, probe_head(column, vc), 3);
      drain();
    end
    $display("%0d flits squashed after a cut-through", cut_squashed);
    if (cut_squashed == 0) fail("no flit cut through behind a double-bit error");
  endtask

  // A double-bit error on a buffered packet toward a held column, released
  // once the error is in place. The flits behind the failing flit are
  // released in consecutive cycles, from the cycle after it leaves when the
  // next flit was read in its decode cycle and is squashed, or from the
  // second cycle after for discards alone. Flits that arrive after the error
  // are discarded at the front of their empty queue, granted in the cycle
  // after their link stage and released six cycles after ingress.
  task automatic release_case(string name, int length, int target, bit open_end, bit starve = 1'b0);
    flit_t         packet   [$];
    int            column;
    int            vc;
    int            pkt;
    int            first;
    int            payload;
    int            expected;
    longint        row;
    longint        start;
    release_seen_t seen     [$];

    column           = rand_below(int'(T));
    vc               = rand_below(NumVcs);
    payload          = HdrWidth + 3;
    row_hold[column] = 1'b1;
    queue_packet(vc, probe_head(column, vc), MaxPacketFlits);
    queue_packet(vc, probe_head(column, vc), 1);
    build_packet(vc, probe_head(column, vc), length, packet);
    for (int i = 0; i < (open_end ? target + 1 : length); i++) queue_flit(packet[i]);
    if (!open_end) queue_packet(vc, probe_head(column, vc), 3);
    wait_sent();
    wait_cycles(30);

    pkt = -1;
    foreach (expect_q[vc][i]) begin
      if (expect_q[vc][i].data[DataW-1-:SerialW] == packet[0].data[DataW-1-:SerialW])
        pkt = expect_q[vc][i].pkt;
    end
    if (pkt < 0) fail("testbench: packet under test not found");
    first = release_log.size();
    $display("cycle %0d: %s, packet %0d on VC %0d toward column %0d", cycle, name, pkt, vc, column);
    flip_bits(packet[target].data, payload, payload + 6);
    expect_cut(vc, packet[target].data);

    // A starved case returns just the row credits that the reads up to the
    // failing flit need, so the flit behind it cannot be read in the
    // failing decode cycle and is discarded.
    if (starve) begin
      @(negedge clk);
      row_hold[column] = 1'b0;
      repeat (target + 2) @(negedge clk);
      row_hold[column] = 1'b1;
      wait_cycles(40);
    end
    row_hold[column] = 1'b0;
    if (open_end) begin
      while (expect_q[vc].size() > 0) @(posedge clk);
      for (int i = target + 1; i < length; i++) queue_flit(packet[i]);
      queue_packet(vc, probe_head(column, vc), 3);
    end
    drain();

    for (int i = first; i < release_log.size(); i++) seen.push_back(release_log[i]);
    expected = length - 1 - target;
    if (!fail_row.exists(pkt)) fail($sformatf("%s: failing flit never left", name));
    row = fail_row[pkt];
    if (seen.size() != expected) begin
      fail($sformatf("%s: %0d releases, expected %0d", name, seen.size(), expected));
    end
    start = (expected > 0 && seen[0].cycle == row + 1 && !starve) ? row + 1 : row + 2;
    if (expected > 0) begin
      $display("%s: %0d releases from cycle %0d, the failing flit left in cycle %0d", name,
               seen.size(), seen[0].cycle, row);
    end
    foreach (seen[i]) begin
      longint due;
      due = open_end ? seen[i].arrived + 6 : start + longint'(i);
      if (seen[i].pkt != pkt || seen[i].index != target + 1 + i || seen[i].cycle != due) begin
        fail($sformatf(
             "%s: release %0d for packet %0d flit %0d in cycle %0d, expected packet %0d flit %0d in cycle %0d (failing flit left in cycle %0d)",
             name,
             i,
             seen[i].pkt,
             seen[i].index,
             seen[i].cycle,
             pkt,
             target + 1 + i,
             due,
             row
             ));
      end
    end
  endtask

  task automatic test_release_dbe();
    row_delay_min = 1;
    row_delay_max = 3;
    for (int round = 0; round < 4; round++) begin
      release_case("double-bit error in a header", 4, 0, 1'b0);
      release_case("double-bit error in a one-flit packet", 1, 0, 1'b0);
      release_case("double-bit error in a second flit", MaxPacketFlits, 1, 1'b0);
      release_case("double-bit error in a middle flit", 6, 2, 1'b0);
      release_case("double-bit error in a last flit", 4, 3, 1'b0);
      release_case("double-bit error before the rest arrives", 6, 2, 1'b1);
      release_case("double-bit error in a header before the rest arrives", 5, 0, 1'b1);
      release_case("double-bit error in a header, next flit without a credit", 4, 0, 1'b0, 1'b1);
      release_case("double-bit error in a middle flit, next flit without a credit", 6, 2, 1'b0,
                   1'b1);
    end
    if (releases_total == 0) fail("no release seen");
  endtask

  // Core reset while trains cut through, with a head at each stage
  task automatic test_reset_train();
    for (int offset = 0; offset < 8; offset++) begin
      start_random(100000, 100, MaxPacketFlits, MaxPacketFlits);
      random_paced    = 1'b1;
      random_start_pm = 1000;
      row_delay_min   = 1;
      row_delay_max   = 3;
      wait_cycles(rand_range(100, 300));
      do @(posedge clk); while (!(in_valid && in_ready && in_flit.head));
      wait_cycles(offset);
      $display("cycle %0d: reset %0d cycles after a head", cycle, offset);
      apply_reset(3);
      wait_ready();
      fill_tables();
    end
    start_random(400, 100, 1, MaxPacketFlits);
    wait_random_done();
  endtask

  `include "dv/unit/in_port/tb_in_port_queues.svh"
  `include "dv/unit/in_port/tb_in_port_credits.svh"

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    // Give the asynchronous reset a real falling edge, because flops start from
    // random values and would otherwise reset only at the first clock edge.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 400000;
    rng_state = seed * 32'h9E37_79B9 + 32'h1234_5678;
    if (rng_state == 0) rng_state = 1;

    cycle              = 0;
    next_packet        = 0;
    serial             = 0;
    flits_in           = 0;
    flits_out          = 0;
    last_latency       = 0;
    diverted           = 0;
    eligible_seen      = 0;
    worst_latency      = 0;
    max_queue          = 0;
    shut_bank_cycles   = 0;
    shut_window_cycles = 0;
    shut_counting      = 1'b0;
    offset_vc          = -1;
    grant_cycle        = -1000;
    cut_squashed       = 0;
    choice_watch       = 1'b0;
    offset_seen        = '{default: 0};
    offset_cut         = '{default: 0};
    random_paced       = 1'b0;
    random_start_pm    = 0;
    pace               = 0;
    sweep_cycles       = 0;
    ready_seen         = 1'b0;
    sweep_seen         = 1'b0;
    in_reset           = 1'b1;
    random_column_mask = '1;
    random_vc_mask     = '1;
    random_both        = 1'b0;
    random_cap         = 0;
    random_rate        = 0;
    random_len_min     = 1;
    random_len_max     = 1;
    release_cycle      = 0;
    row_delay_min      = 1;
    row_delay_max      = 12;
    random_packets     = 0;
    own_group          = 0;
    own_router         = 0;
    for (int p = 0; p < P; p++) begin
      port_role[p] = RoleLocal;
      status_backlog[p] = 0;
      status_asleep[p] = 1'b0;
      status_full[p] = 1'b0;
      port_flits[p] = 0;
    end
    clear_state();

    in_valid   = 1'b0;
    in_flit    = '0;
    tbl_wr     = '0;
    tbl_swap   = 1'b0;
    tbl_rd_req = '0;
    for (int c = 0; c < T; c++) row_crd[c] = '0;
    adapt_cfg   = AdaptCfgReset;
    pwr_cfg     = PwrCfgReset;
    class_awake = '1;

    setup_config(test_name == "errors");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_ready();
    fill_tables();

    case (test_name)
      "latency":      test_latency();
      "random":       test_random();
      "errors":       test_errors();
      "nocredit":     test_nocredit();
      "onebank":      test_onebank();
      "bankwake":     test_bankwake();
      "bank_margin":  test_bank_margin();
      "bank_return":  test_bank_return();
      "bank_power":   test_bank_power();
      "read_rate":    test_read_rate();
      "divert":       test_divert();
      "edge":         test_edge();
      "ecc":          test_ecc();
      "swap":         test_swap();
      "sweep":        test_sweep();
      "reset":        test_reset();
      "cut_refill":   test_cut_refill();
      "new_column":   test_new_column();
      "dbe_cut":      test_dbe_cut();
      "cut_held":     test_cut_held();
      "status_lag":   test_status_lag();
      "reset_train":  test_reset_train();
      "release_dbe":  test_release_dbe();
      "limit_divert": test_limit_divert();
      "col_block":    test_col_block();
      "alternate":    test_alternate();
      "dbe_other":    test_dbe_other();
      "vc_full":      test_vc_full();
      "bank_queues":  test_bank_queues();
      "miss_beside":  test_miss_beside();
      "scan_stuck":   test_scan_stuck();
      "discard_cut":  test_discard_cut();
      "pc_length":    test_pc_length();
      "pc_dbe":       test_pc_dbe();
      "pc_marks":     test_pc_marks();
      "pc_miss":      test_pc_miss();
      "pc_stream":    test_pc_stream();
      "pc_beside":    test_pc_beside();
      "pc_reset":     test_pc_reset();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

endmodule
